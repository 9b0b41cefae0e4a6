#!/usr/bin/env python3
"""Turn the ISA simulator's commit log into a program trace.

The trace starts with "R <n> <value>" for x1 to x31 as they stand at the start
symbol, then has one "<pc> <insn> <rd> <rd_val> <mem_addr>" line for every
instruction committed before the stop symbol. All fields are hex except rd and
n. rd is 0 when no integer register is written, mem_addr is 0 for non-memory
instructions, and a load gives the loaded value as rd_val.
"""

import re
import sys

LINE = re.compile(r"core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)")


def symbols(path):
    table = {}
    with open(path) as file:
        for line in file:
            fields = line.split()
            if len(fields) == 3:
                table[fields[2]] = int(fields[0], 16)
    return table


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: trace.py LOG SYMBOLS START STOP")
    log_path, symbol_path, start_name, stop_name = sys.argv[1:]
    table = symbols(symbol_path)
    start = table[start_name]
    stop = table[stop_name]
    regs = [0] * 32
    out = sys.stdout
    started = False
    count = 0

    with open(log_path) as log:
        for line in log:
            match = LINE.match(line)
            if not match:
                continue
            pc = int(match.group(1), 16)
            insn = int(match.group(2), 16)
            if started and pc == stop:
                break
            if not started and pc == start:
                started = True
                for n in range(1, 32):
                    out.write(f"R {n} {regs[n]:016x}\n")
            fields = match.group(3).split()
            rd = 0
            value = 0
            addr = 0
            index = 0
            while index < len(fields):
                name = fields[index]
                if re.fullmatch(r"x\d+", name):
                    rd = int(name[1:])
                    value = int(fields[index + 1], 16)
                    regs[rd] = value
                    index += 2
                elif name == "mem":
                    addr = int(fields[index + 1], 16)
                    index += 3 if index + 2 < len(fields) and fields[index + 2].startswith("0x") else 2
                elif started:
                    sys.exit(f"unexpected field '{name}' at pc {pc:x}")
                else:
                    index += 1
            if not started:
                continue
            if insn & 3 != 3:
                sys.exit(f"compressed instruction at pc {pc:x}")
            out.write(f"{pc:016x} {insn:08x} {rd} {value:016x} {addr:016x}\n")
            count += 1

    if not started:
        sys.exit(f"start symbol {start_name} never reached")
    if pc != stop:
        sys.exit(f"stop symbol {stop_name} never reached")
    print(f"{count} instructions", file=sys.stderr)


if __name__ == "__main__":
    main()
