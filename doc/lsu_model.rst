Load-store unit protocol models
===============================

We check the memory-ordering and replay protocol of ``rq_lsu`` with two
Murphi models before the RTL of the load queue, the store queue, the
forwarding search and the ordering searches is written. The message model
follows the messages between the core, the unit, the cache and one remote
writer. The pipeline model follows the load and store pipes cycle by cycle
with the timing and bypasses of ``doc/lsu_microarchitecture.rst`` and
nothing else. Both are in ``model/`` and are run by ``make model``, which
calls ``model/run.sh``. The script translates each model with rumur into
``build/model/``, compiles the checker and runs it with a limit of 300
seconds.

What the models check
---------------------

Both models check every committed load's value against RVWMO for this core.
A load must return the youngest older local store to the same bytes if there
is one. Otherwise it returns a memory version that is not older than the one
that an earlier load to the same bytes committed with (CoRR), and not older
than memory at the time the last predecessor of an older fence performed.
A load that forwarded is also held to CoRR once its store has been written.
The models keep a version per byte (per address in the message model), and
each committed load is checked against these versions, so a wrong value at
commit is a missed violation.

Both models also check that committed stores are written exactly once and in
program order, that a load gets at most one cancel and then at most one
wakeup, and that at commit a load that was cancelled has had exactly one
wakeup and a load that was not cancelled has had none. A faulting load gets
its cancel and never commits, because the core takes the trap by a flush.

A false violation is a report that the rules give no reason for. For the
store's search, it is a report of a load that holds no value at the time of
the search, because its pass is being cancelled or it is waiting. For the
load's search, it is also a report of a load whose line has not left the
cache since the M cycle of the pass that gave it its value. The pipeline
model keeps ghost bits for "holds a value" and "line left since the read",
set from the events themselves and not from ``searched`` or ``observed``,
and asserts them at every search that finds a load. Reports that the rules
allow but that are not strictly needed are not flagged. These are a load
whose line was evicted with no write, a load that forwarded and then saw an
invalidate, and, in the message model, a load whose cache answer is still
on its way.

A hang fails both models. The message model has no clock, and every move of
the cache and the remote writer is limited, so a hang ends in a state with
no enabled rule, which the checker reports as a deadlock. The pipeline model
always has a next cycle, so it counts cycles in which the pipes are empty
and nothing is allocated, issued, completed, committed or written. Eight
such cycles in a row fail the run, which is more than the longest legal
wait of a refill (two cycles) and a slot reservation (two cycles).

Message model
-------------

``model/lsu_msg.m`` holds a program of two loads, one store and one fence in
any order, with the fence never first. The two loads take address 0 or 1 and
the store takes address 0, because the addresses are symmetric. Each address
is a whole doubleword in its own line. The fence is ``rw,rw``, ``r,r`` or
``w,r``. The core allocates in order, issues loads and stores in any order,
commits in order and flushes from a reported or faulting load when it
reaches commit. The unit runs a load pass as one step: fence check, the
store-queue search, the search of younger loads, then forwarding or a cache
request. A store's issue writes its address, searches the load queue and
completes. The cache answers each request with hit, miss or nack through an
in-order queue of four, which it shares with refills. A message that the
receiver's state does not expect is an error.

Unit outputs (cancel, wakeup, completion and violation report) reach the
core in the step that raises them, so a report always arrives with the
completion it travels with. The invalidate and the store acceptance are also
seen by the unit in the step in which they happen, because the counterexamples
below show that the protocol needs this. The environment may make one remote
write, one nack answer and one faulting first pass in each run.

Pipeline model
--------------

``model/lsu_pipe.m`` holds the load pipe A, M and W, the store pipe A, M and
its completion in M+1, the violation report register, the two-cycle slot
reservation and the registered fence hold. The program is again two loads,
one store and one full fence, with the fence never first. Loads and stores
work on one doubleword of two bytes in one line, so partial overlaps and the
store wait are covered. The store writes byte 0 or both bytes and each load
reads byte 0, byte 1 or both. The core allocates one op a cycle, may hold a
load or store back for one cycle in the whole run, and must leave the A slot
free two cycles after ``ld_slot_free`` is low.

The timing is the contract's. The store's address is written at the end of
store A. ``searched`` is set at the end of load M. A load in W whose pass is
cancelled is left out of both searches, and its ``searched`` and
``observed`` bits are cleared at the end of W. An invalidate sets
``observed`` for loads that have searched and for the load in M. A refill
makes the load in W that missed and every load waiting for the line ready.
A load in M in the cycle in which the cache accepts a store still finds the
entry. Readiness for the store and fence reasons is a level. The store's
search in M is reported in M+1 with its completion, the load's search in M
is reported in W, and the older of the two wins. A mispredict or flush in
cycle C also drops the op that arrives in A in C+1. In every cycle the
environment chooses the cache answer, whether a refill arrives (at the
latest two cycles after a miss) and whether the cache takes the store
write. It may also make one remote write (to byte 0, byte 1 or both), one
mispredict at any op and one cycle of store-write backpressure in each run.

Results
-------

Both models pass. The figures are from ``model/run.sh`` on eight threads.

.. list-table::
   :header-rows: 1

   * - Model
     - Programs
     - States
     - Run time
     - Verdict
   * - ``lsu_msg``
     - 108
     - 13,466,825
     - 44 s
     - no error, no deadlock
   * - ``lsu_pipe``
     - 162
     - 4,913,463
     - 150 s
     - no error, no hang

What the models leave out
-------------------------

The full-size models did not finish in five minutes, so both were cut down.
The message model leaves out mispredicts, evictions, a second remote write,
partial overlaps and more than one line per address. The pipeline model
leaves out nacks, evictions, faulting loads, a second remote write and the
``r,r`` and ``w,r`` fences, which the message model covers, and it has a
single line, so a refill of another line is never seen. Neither model has
queue pointers with wrap bits, allocation bundles, the allocation-ready
limit, the port kill inputs, store exceptions, the writeback register or
the events. Queue entries are indexed by program position, so age is
exact. Sizes beyond two loads and one store (for example three loads to one
address) are not covered, and neither is a core that holds an op back for
more than one cycle.

Rules we had to decide
----------------------

These are the rules that the contract leaves open and that the models use.

* A cache hit in W returns the line's content as it was in the load's M
  cycle, and a line refilled in cycle X can be hit by a request in M in X.
* A remote write changes memory at the end of its cycle, after a store that
  the cache accepts in the same cycle.
* The cache holds the line of every store it accepts, from the acceptance
  cycle on, so a remote write to that line is reported on the invalidate
  input.
* A line that is refilled in a cycle and written remotely in the same cycle
  is reported on the invalidate input in that cycle, and loads waiting for
  the line still become ready.
* The invalidate input is driven in the cycle in which the line leaves the
  cache, never later than a refill or answer that follows it.
* For the load in W that is cancelled, the clear of ``observed`` wins over
  an invalidate in the same cycle.
* The fence hold seen in M is a register built from the fence queue's own
  registers, one cycle behind the queue, while the fence reason's readiness
  is taken from the queue itself.
* A faulting load neither searches nor is searched.
* The slot reservation counts loads that are waiting at the start of the
  cycle, so a load cancelled in W with a nack reserves its slot from the
  next cycle.
* A report that names a load killed in the same cycle is dropped, and the
  core commits an op no earlier than the cycle after its completion.
* A load that forwarded keeps ``observed`` like any other load. Leaving it
  out would miss the case of ``mc_drain_remote`` after the fix, but we have
  not run the models with that change.

Counterexamples
---------------

Each counterexample is kept as a directed test of the unit at its ports.
The first two were found by the pipeline model and the rest by the message
model. Each fix was checked by running the model again, and the store-line
fix was also checked by removing it again from the message model, which
then fails with the same CoRR error.

.. list-table::
   :header-rows: 1

   * - Case
     - Rule broken
     - Fix
     - Test and stimulus
   * - A younger load hits on a line in the cycle of its refill, and a
       remote write to the line in that cycle is not reported because the
       line was not held at the start of the cycle. An older load then reads
       the new value.
     - CoRR
     - The cache reports the invalidate of a line that is refilled in the
       cycle of a remote write to it.
     - ``mc_refill_inv``. An older load misses, the refill arrives with a
       remote write and its invalidate while a younger load to the same
       bytes is in M, and the older load's retry must report the younger.
   * - A store is accepted for a line the cache does not hold, a younger
       load in M forwards from it in that cycle, and a remote write in the
       next cycle is not reported. An older load then reads the remote
       value.
     - CoRR
     - The cache holds the line of every store it accepts, so the remote
       write is reported on the invalidate input.
     - ``mc_drain_remote``. A store and two younger loads to the same
       doubleword, the first load missing, the second in M in the
       acceptance cycle, a remote write with its invalidate in the next
       cycle, and the first load's retry must report the second.
   * - The cache answers a hit with data read after the line left and came
       back, later than the load's M cycle. The load's search ran before
       the younger load was marked, so the older load holds the newer value.
     - CoRR
     - A hit returns the line's content as of the load's M cycle.
     - ``mc_late_data``. An older load in M in the cycle of an invalidate
       and refill of its line, with a younger load to the same bytes done
       earlier, and the older load must return the old value or report the
       younger.
   * - The invalidate reaches the unit after a refill of the same line, so
       an older load searches before the younger load is marked and then
       hits on the refilled line.
     - CoRR
     - The invalidate input is driven in the cycle the line leaves.
     - ``mc_inv_late``. A remote write and a refill of one line in
       consecutive cycles, an older load in M in the refill cycle and a
       younger load to the same bytes done before, and the older load must
       report the younger.
   * - The unit learns of a store's acceptance later than the cache performs
       it, so a load forwards the entry's data after a remote write has
       replaced it.
     - CoRR
     - The entry is freed in the acceptance cycle and a load forwards from
       it only when its M is that cycle.
     - ``mc_accept_late``. A store accepted while a younger load is in A,
       a remote write with its invalidate in the acceptance cycle, and the
       load in M in the next cycle must read the cache, not the entry.
