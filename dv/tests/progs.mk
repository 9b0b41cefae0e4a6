# RV64IM program tests: ELF files and commit traces under build/progs

PROGS := qsort list matmul crc32 muldiv

PROG_SRC := dv/tests/cases
PROG_OUT := build/progs
RV_PREFIX ?= riscv64-unknown-elf-
SPIKE ?= $(firstword $(wildcard build/spike/riscv/data/bin/spike) spike)
PYTHON ?= python3

RV_CFLAGS := -march=rv64im -mabi=lp64 -mcmodel=medany -O2 -ffreestanding \
	-fno-tree-loop-distribute-patterns -Wall -Werror
RV_LDFLAGS := -nostdlib -T $(PROG_SRC)/link.ld -Wl,--no-warn-rwx-segments

.PHONY: progs
progs: $(PROGS:%=$(PROG_OUT)/%.trace)

$(PROG_OUT)/%.elf: $(PROG_SRC)/%.c $(PROG_SRC)/crt0.S $(PROG_SRC)/link.ld
	@mkdir -p $(PROG_OUT)
	$(RV_PREFIX)gcc $(RV_CFLAGS) $(RV_LDFLAGS) $(PROG_SRC)/crt0.S $< -lgcc -o $@

# The program's exit code is the simulator's, so a failed self-check stops here.
$(PROG_OUT)/%.trace: $(PROG_OUT)/%.elf dv/tests/trace.py
	$(RV_PREFIX)nm $< > $(PROG_OUT)/$*.sym
	$(SPIKE) --isa=rv64im --log-commits $< 2> $(PROG_OUT)/$*.log
	$(PYTHON) dv/tests/trace.py $(PROG_OUT)/$*.log $(PROG_OUT)/$*.sym _start rv_exit > $@.tmp
	mv $@.tmp $@

.PRECIOUS: $(PROG_OUT)/%.elf

# Memory image of the program for the fetch front end's cache model.
progs: $(PROGS:%=$(PROG_OUT)/%.hex)
$(PROG_OUT)/%.hex: $(PROG_OUT)/%.elf
	$(RV_PREFIX)objcopy -O verilog $< $@

# Replays every trace on the package's models alone, without the block.
.PHONY: progs-check
progs-check: progs
	@passed=0; failed=0; \
	for prog in $(PROGS); do \
		log=$(PROG_OUT)/$$prog.check.log; \
		if $(call sim_cmd,dv/tb/rq_rv_pkg.sv dv/tb/rq_rv_selftest.sv,rq_rv_selftest,1,,+TRACE=$(PROG_OUT)/$$prog.trace,$(PROG_OUT)/$$prog.check.status) \
			> $$log 2>&1 && grep -q "TEST rv_selftest PASS" $$log; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
			echo "failed: $$prog (log $$log)"; \
		fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
