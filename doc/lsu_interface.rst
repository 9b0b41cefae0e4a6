Load-store unit interface
=========================

``rq_lsu`` holds every load, store and fence of the core from dispatch until
it leaves memory order. It executes one load and one store a cycle, forwards
store data to younger loads, and keeps RVWMO for cacheable main memory. Loads
and stores are allocated in program order and may execute out of order. A
load may run ahead of older stores whose addresses are not yet known. When
such a store later shows that the load read the wrong value, the unit reports
the load, and the core refetches from it when it reaches commit. Committed
stores are written to the data cache in program order. The cache sits outside
the unit behind the cache port described below.

The load and store inputs follow the timing of Randers-IQ's load and
store-address issue ports, so a load's dependents can wake three cycles after
the load is issued and be cancelled one cycle later. Addresses are physical,
since this release has no address translation. Device memory, atomics and
memory-dependence prediction are not part of it.

This document specifies what is seen at the ports of ``rq_lsu``. A testbench
written from it, without the RTL, must be able to predict or check every
output.

Clock, reset and sizes
----------------------

Everything runs on ``clk`` (400 MHz at the ASAP7 slow corner). ``rst_n`` is
asynchronous and active low, and the integrator releases it synchronously to
``clk``. A cycle is named by the rising edge that ends it, so "in cycle N"
means sampled at the end of cycle N. Multi-slot buses are flat vectors and
slot ``i`` of a field of width ``W`` is bits ``[i*W +: W]``. Slot 0 is the
oldest in program order.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LQ_ENTRIES``
     - 32
     - load-queue entries, a power of two, at least 4
   * - ``SQ_ENTRIES``
     - 32
     - store-queue entries, a power of two, at least 4
   * - ``FENCES``
     - 8
     - fence-queue entries, a power of two from 4 to 32
   * - ``PADDR_W``
     - 40
     - physical address bits
   * - ``ROB_ID_W``
     - 7
     - reorder-buffer id bits

The fence queue has at least four entries because a bundle can hold four
fences, and at most 32 because the kill count of a larger queue does not fit
in the cycle at 400 MHz (64 entries missed by 2.5 ps in ``make synth BLOCK=lsu SYNTH_PARAMS=FENCES=64``).
Elaboration stops on any other size.

Below, ``LQ_IDX_W`` is log2(``LQ_ENTRIES``) and ``SQ_IDX_W`` is
log2(``SQ_ENTRIES``). Destination tags are 7 bits, branch masks 16 bits and
checkpoint tags 4 bits, as in Randers-IQ. A doubleword address is physical
address bits ``[PADDR_W-1:3]`` and a line address is bits ``[PADDR_W-1:6]``,
because lines are 64 bytes. Byte ``i`` of a doubleword is at byte address
``8*dw + i`` and sits in data bits ``[8*i +: 8]`` and byte-mask bit ``i``.

Stage names
-----------

A load or store goes through the stages below. A is the cycle in which the op
is at the unit's load or store input (``rq_lsu_ld_valid`` or
``rq_lsu_st_valid`` high), or in which a retry enters the load pipe. On
Randers-IQ's clock A is T+1, where T is the cycle in which the op is on its
issue port, because the register file is read at the start of T+1.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Load pipe
     - Store pipe
   * - A
     - T+1
     - effective address, alignment and range checks
     - effective address, checks, address and data written into the store
       queue at the end of A
   * - M
     - A+1
     - cache request, search of older stores, search of younger loads,
       fence check
     - search of younger loads
   * - W
     - A+2
     - cache answer, outcome of the pass, cancel or completion
     - completion and its violation report
   * - WB
     - A+3
     - register write of the loaded value
     -

A pass is one trip of a load through A, M and W. The first pass starts at the
load input. A pass that does not complete leaves the load waiting in the load
queue, and each later pass, a retry, starts from the queue. Every load
completes in exactly one pass, unless it is killed or flushed first.

Allocation
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_lsu_alloc_valid``
     - in
     - 4
     - slot holds a memory op, contiguous from slot 0
   * - ``rq_lsu_alloc_ready``
     - out
     - 1
     - the unit takes a bundle in this cycle (a register)
   * - ``rq_lsu_alloc_kind``
     - in
     - 4 x 2
     - 0 load, 1 store, 2 fence, 3 reserved and must not be sent
   * - ``rq_lsu_alloc_fence``
     - in
     - 4 x 4
     - fence bits, bit 3 predecessor read, 2 predecessor write, 1 successor
       read, 0 successor write; ignored for other kinds
   * - ``rq_lsu_alloc_rob_id``
     - in
     - 4 x ``ROB_ID_W``
     - reorder-buffer id, returned on the op's completion and report
   * - ``rq_lsu_alloc_mask``
     - in
     - 4 x 16
     - branch mask, bit ``t`` set for every older unresolved branch ``t``
   * - ``rq_lsu_alloc_lq_idx``
     - out
     - 4 x ``LQ_IDX_W``
     - load-queue index that the slot gets if it is a load
   * - ``rq_lsu_alloc_sq_idx``
     - out
     - 4 x ``SQ_IDX_W``
     - store-queue index that the slot gets if it is a store

The core allocates every load, store and fence at dispatch, in program order.
A bundle is taken whole in a cycle in which ``rq_lsu_alloc_ready`` and
``rq_lsu_alloc_valid[0]`` are high. A valid pattern other than 0001, 0011,
0111 or 1111 is illegal. Slots given while ready is low are ignored.

``rq_lsu_alloc_ready`` is a register. It is high in cycle N+1 when, after
every allocation, commit, drain, fence completion and kill of cycle N, the
load queue, the store queue and the fence queue each have at least four free
entries, and low otherwise. Four are needed because every slot of a bundle
may be a fence. For example, ``fence r,rw; fence rw,rw; lw; fence r,rw``
takes three fence entries and one load entry in one cycle.

The index outputs are valid in the same cycle, whether or not the bundle is
taken, and are computed from registered tails. Slot ``i``'s load-queue index
is the load-queue tail plus the number of load slots older than ``i`` in the
bundle, modulo ``LQ_ENTRIES``, and likewise for stores. For a slot of another
kind the value is unspecified. Reset sets every tail to 0, so the first load
after reset gets load-queue index 0 and the first store gets store-queue
index 0. A taken bundle advances each tail by the number of slots of its kind
that are not killed in that cycle.

A queue entry is freed at the end of the cycle in which:

* a load commits or is killed (load queue),
* the cache accepts a store's write, or the store is killed before it commits
  (store queue),
* a fence's completion goes out, or the fence is killed (fence queue).

Freed entries count towards ``rq_lsu_alloc_ready`` from the next cycle.

Load input
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_lsu_ld_valid``
     - in
     - 1
     - a load is in A
   * - ``rq_lsu_ld_kill``
     - in
     - 1
     - drop the load in A (Randers-IQ's port kill); ignored while
       ``rq_lsu_ld_valid`` is low
   * - ``rq_lsu_ld_lq_idx``
     - in
     - ``LQ_IDX_W``
     - its load-queue index, as returned at allocation
   * - ``rq_lsu_ld_tag``
     - in
     - 7
     - destination tag, 0 for ``x0``
   * - ``rq_lsu_ld_base``
     - in
     - 64
     - base register value
   * - ``rq_lsu_ld_imm``
     - in
     - 12
     - immediate, sign-extended before the add
   * - ``rq_lsu_ld_size``
     - in
     - 2
     - 0 byte, 1 half, 2 word, 3 doubleword
   * - ``rq_lsu_ld_signed``
     - in
     - 1
     - 1 sign-extends the loaded value, 0 zero-extends it
   * - ``rq_lsu_ld_mask``
     - in
     - 16
     - branch mask
   * - ``rq_lsu_ld_slot_free``
     - out
     - 1
     - low in cycle N forbids a new load in A in N+2 (see Waiting and retry)

The unit always takes a load in A. The effective address is the 64-bit sum of
the base and the sign-extended immediate, modulo 2^64. A load dropped by
``rq_lsu_ld_kill`` has no effect at all. It was not taken, and Randers-IQ
presents it again later with the same index.

The core must present a load only after the cycle in which it was allocated,
only once unless it was dropped by ``rq_lsu_ld_kill``, never after it was
killed or flushed (the one exception is given under Branches, flush and
reset), and never in A in cycle N+2 when ``rq_lsu_ld_slot_free`` was low in
N. The mask may still hold a bit ``t`` whose correct resolve came in the cycle
before A, and the unit clears it (Randers-IQ's port mask lags its queue by one
cycle). The integrator wires ``rq_lsu_ld_slot_free`` to Randers-IQ's
``rq_iss_ready`` of the load port, whose ready in N allows an op on the port
in N+1, which is A in N+2.

Store input
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_lsu_st_valid``
     - in
     - 1
     - a store is in A
   * - ``rq_lsu_st_kill``
     - in
     - 1
     - drop the store in A; ignored while ``rq_lsu_st_valid`` is low
   * - ``rq_lsu_st_sq_idx``
     - in
     - ``SQ_IDX_W``
     - its store-queue index, as returned at allocation
   * - ``rq_lsu_st_base``
     - in
     - 64
     - base register value
   * - ``rq_lsu_st_imm``
     - in
     - 12
     - immediate, sign-extended before the add
   * - ``rq_lsu_st_data``
     - in
     - 64
     - store value in the low bytes
   * - ``rq_lsu_st_size``
     - in
     - 2
     - as for loads
   * - ``rq_lsu_st_mask``
     - in
     - 16
     - branch mask

The store input works like the load input, except that it has no ready. A
store is taken once, and a store dropped by ``rq_lsu_st_kill`` comes again
later. At the end of A the unit writes the store's doubleword address, byte
mask and data into its entry, with the value moved into the byte lanes of its
address. For example, ``sh`` of 0xabcd to 0x1006 writes doubleword 0x200 with
byte mask 1100_0000 and data 0xabcd in bits ``[63:48]``. From the next cycle
the store takes part in forwarding and its search runs in M. A store with an
exception writes nothing.

Commit
------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_lsu_cmt_loads``
     - in
     - 3
     - number of loads that commit in this cycle, 0 to 4
   * - ``rq_lsu_cmt_stores``
     - in
     - 3
     - number of stores that commit in this cycle, 0 to 4

A commit of ``n`` loads commits the ``n`` oldest uncommitted loads, and the
same for stores. The core commits an op only in a cycle after its completion
came out, only without an exception, and never a load that was reported in
violation (it flushes instead, see Violation report). Fences have no commit
input, because their entry is freed by their completion. A committed store is
written to the cache later, in program order, and cannot be killed or
flushed. A committed op has no unresolved older branch, so its mask is empty.

Branch and flush inputs
-----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_lsu_br_valid``
     - in
     - 1
     - a branch resolves in this cycle
   * - ``rq_lsu_br_mispredict``
     - in
     - 1
     - it was mispredicted
   * - ``rq_lsu_br_tag``
     - in
     - 4
     - its checkpoint tag
   * - ``rq_lsu_flush``
     - in
     - 1
     - drop every uncommitted op

The rules for these inputs are under Branches, flush and reset.

Load results
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_lsu_cancel_valid``
     - out
     - 1
     - the first pass of a load in W does not complete
   * - ``rq_lsu_cancel_tag``
     - out
     - 7
     - that load's destination tag
   * - ``rq_lsu_wake_valid``
     - out
     - 1
     - a retry in W completes (Randers-IQ's refill bus)
   * - ``rq_lsu_wake_tag``
     - out
     - 7
     - that load's destination tag
   * - ``rq_lsu_wb_valid``
     - out
     - 1
     - register write of a loaded value
   * - ``rq_lsu_wb_tag``
     - out
     - 7
     - destination tag
   * - ``rq_lsu_wb_data``
     - out
     - 64
     - the value, sign- or zero-extended to 64 bits

Cancel is raised in W of a load's first pass when that pass does not
complete, including a pass with an exception, and never for a retry. The tag
may be 0. Wakeup is raised in W of a retry that completes, and never for tag
0. The writeback port carries, in WB, every pass that completed without an
exception in W, first pass or retry, except for tag 0. A kill or flush never
drops the writeback (see LR-1 in the design review). Writing the destination
of a load that was killed is harmless to Randers-IQ, because that tag stays
not ready until its next producer broadcasts.

The loaded value is the ``size`` bytes from the load's byte offset in the
doubleword, taken from the forwarded store or from the cache data, then
extended. For example, a signed byte load from 0x1003 that hits with
doubleword data 0x0000_0000_8000_0000 returns 0xffff_ffff_ffff_ff80.

A load therefore sees one of three sequences on these ports. A first pass
that completes gives its writeback and nothing else. A first pass that does
not complete gives one cancel, then one wakeup and one writeback when a later
retry completes. A load with an exception gives one cancel and nothing else.
A kill or flush can cut a sequence short.

Completions and violation report
--------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_lsu_ld_cmp_valid``
     - out
     - 1
     - a load completes
   * - ``rq_lsu_ld_cmp_rob_id``
     - out
     - ``ROB_ID_W``
     - its reorder-buffer id
   * - ``rq_lsu_ld_cmp_cause``
     - out
     - 4
     - exception cause, 0 for none
   * - ``rq_lsu_ld_cmp_addr``
     - out
     - 64
     - its effective address
   * - ``rq_lsu_st_cmp_valid``, ``rq_lsu_st_cmp_rob_id``,
       ``rq_lsu_st_cmp_cause``, ``rq_lsu_st_cmp_addr``
     - out
     - 1, ``ROB_ID_W``, 4, 64
     - a store completes, as for loads
   * - ``rq_lsu_fn_cmp_valid``, ``rq_lsu_fn_cmp_rob_id``,
       ``rq_lsu_fn_cmp_cause``
     - out
     - 1, ``ROB_ID_W``, 4
     - a fence completes; the cause is always 0
   * - ``rq_lsu_viol_valid``
     - out
     - 1
     - a load is in violation and must be refetched
   * - ``rq_lsu_viol_rob_id``
     - out
     - ``ROB_ID_W``
     - its reorder-buffer id

A load completes once, in W of the pass that completes, with or without an
exception. A store completes once, in the cycle after its M cycle (A+2),
together with the violation report of its search. A fence completes once,
when it clears (see Fences). While a valid is low, the other outputs of its
group are unspecified.

Timing
------

Every output of a load or store pass is fixed relative to its A cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Cycle
     - When
   * - ``rq_lsu_evt_retry``
     - A
     - the op in A is a retry
   * - ``rq_lsu_dc_req_valid``
     - A+1 (M)
     - every load pass without an exception
   * - ``rq_lsu_dc_hit``, ``rq_lsu_dc_miss``, ``rq_lsu_dc_nack`` (inputs)
     - A+2 (W)
     - the cache's answer to that request
   * - ``rq_lsu_cancel_valid``
     - A+2
     - first pass that does not complete
   * - ``rq_lsu_wake_valid``
     - A+2
     - retry that completes
   * - ``rq_lsu_ld_cmp_valid``
     - A+2
     - pass that completes
   * - ``rq_lsu_viol_valid`` (load search)
     - A+2
     - a violation found by the load's search in M
   * - ``rq_lsu_evt_fwd``, ``rq_lsu_evt_miss``, ``rq_lsu_evt_nack``
     - A+2
     - as listed under Events
   * - ``rq_lsu_wb_valid``
     - A+3 (WB)
     - pass that completed without an exception
   * - ``rq_lsu_st_cmp_valid``
     - A+2
     - every store
   * - ``rq_lsu_viol_valid`` (store search)
     - A+2
     - a violation found by the store's search in M

On Randers-IQ's clock a cancel comes in T+3 and the writeback in T+4, which is
the register-read cycle of a dependent that was on its port in T+3. Cancel
depends only on registered state and on whether the cache answered hit, never
on the cache data.

Outcome of a pass
-----------------

A load pass is decided in W by the first case that applies.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - exception found in A
     - completes with the cause
   * - an older fence with the successor-read bit holds the load in M
     - cancelled, waits for the fence
   * - the youngest older overlapping store covers every byte of the load
     - completes with the store's data (forwarding)
   * - that store covers only some of the load's bytes
     - cancelled, waits for that store
   * - no older overlapping store, cache hit
     - completes with the cache data
   * - no older overlapping store, cache miss
     - cancelled, waits for the line
   * - no older overlapping store, cache nack
     - cancelled, ready to retry at once

The cases are explained under Ordering rules and Waiting and retry. Note that
a forwarding pass completes whatever the cache answers.

Cache port
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_lsu_dc_req_valid``
     - out
     - 1
     - load request in M
   * - ``rq_lsu_dc_req_addr``
     - out
     - ``PADDR_W`` - 3
     - doubleword address
   * - ``rq_lsu_dc_hit``
     - in
     - 1
     - the request of the previous cycle hit
   * - ``rq_lsu_dc_data``
     - in
     - 64
     - the whole doubleword, with ``rq_lsu_dc_hit``
   * - ``rq_lsu_dc_miss``
     - in
     - 1
     - the request of the previous cycle missed
   * - ``rq_lsu_dc_nack``
     - in
     - 1
     - the request of the previous cycle could not be served
   * - ``rq_lsu_dc_refill_valid``
     - in
     - 1
     - a line has arrived in the cache
   * - ``rq_lsu_dc_refill_line``
     - in
     - ``PADDR_W`` - 6
     - its line address
   * - ``rq_lsu_dc_inv_valid``
     - in
     - 1
     - a line has left the cache, by probe or eviction
   * - ``rq_lsu_dc_inv_line``
     - in
     - ``PADDR_W`` - 6
     - its line address
   * - ``rq_lsu_dc_st_valid``
     - out
     - 1
     - store write offered
   * - ``rq_lsu_dc_st_ready``
     - in
     - 1
     - the cache takes the store write in this cycle
   * - ``rq_lsu_dc_st_addr``
     - out
     - ``PADDR_W`` - 3
     - doubleword address
   * - ``rq_lsu_dc_st_mask``
     - out
     - 8
     - bytes written
   * - ``rq_lsu_dc_st_data``
     - out
     - 64
     - data in byte lanes; lanes outside the mask are unspecified

The unit sends a load request in M for every pass without an exception,
first pass or retry, including a pass that will forward or is held by a
fence. A request is never refused. The cache answers in the next cycle (W)
with exactly one of hit, miss or nack, and raises none of the three in a
cycle that follows a cycle without a request. The unit ignores the answer to
a request whose pass was killed.

The cache must keep these rules, which the unit relies on. The protocol
models in ``doc/lsu_model.rst`` found the data and invalidate rules, each
with a counterexample that is kept as a directed test.

* Data. A hit returns the doubleword's value including every store write the
  cache accepted before the request's cycle. A store accepted in the
  request's own cycle may or may not be included, because such a load finds
  the store in the queue and does not use those bytes of the cache data. The
  value is the one the line held in the request's cycle (M). A remote write,
  eviction or refill after that cycle must not show in the answer.
* Refill. After a miss of line ``L`` answered in cycle X, the cache sends a
  refill notification of ``L`` in X or a later cycle. One notification serves
  every miss of ``L`` answered in or before its cycle.
* Invalidate. The cache sends an invalidate of a line when the line leaves
  it, by probe or eviction. It holds line ``L`` in every cycle in which it
  sends a refill notification of ``L``, takes a store write to ``L``, or gets
  a request to ``L`` that it answers with a hit. Between such a cycle and a
  later remote write to ``L`` (which takes effect at the end of its cycle),
  both included, there must be an invalidate of ``L``. The invalidate is sent
  in the cycle the line leaves, never after a refill notification or a hit
  answer for ``L`` that follows its leaving. Note that a store write counts,
  and so does a refill in the cycle of a remote write to the same line. A load that forwarded from that store in its acceptance cycle
  keeps the store's value, and only the invalidate lets the load-to-load
  search find that load.
* Progress. The cache does not nack the requests of one load without end, and
  takes a store write within a bounded time.

At most one refill notification and one invalidate come in a cycle. A refill
notification of a line that no load waits for has no effect.

The store write offers the oldest committed store that the cache has not yet
taken. ``rq_lsu_dc_st_valid`` is high in cycle Y exactly when some store that
committed in Y-1 or earlier has not been taken by the end of Y-1. It is a
valid and ready transfer. The store is taken at the end of a cycle in which
valid and ready are both high, and while it waits, valid stays high and the
payload does not change. Every committed store is written once, in program
order, and the next one can follow in the next cycle. A store becomes part of
memory at the end of the cycle in which it is taken. A store with an
exception is never written, because it never commits.

Ordering rules
--------------

Forwarding
~~~~~~~~~~

In M a load compares its doubleword address and byte mask with every store
that is older than it, still in the store queue (committed or not) and whose
address was written in an earlier cycle. Stores whose address is still
unknown are assumed not to overlap, so a load can run past them. Among the
stores that share at least one byte with the load, the youngest decides. If
it covers every byte of the load, the load takes its data, even when that
store is still speculative. If it covers only some bytes, the load waits
until that store has been written to the cache, and older stores are not
merged in. For example, after ``sd`` to 0x1000 and ``sb`` to 0x1005, a
``lw`` from 0x1004 waits for the ``sb``, while a ``lw`` from 0x1000 forwards
from the ``sd``.

Searched and observed
~~~~~~~~~~~~~~~~~~~~~

Both violation searches read two bits of each load entry. ``searched`` is set
at the end of the M cycle of every pass without an exception, together with
the load's address, byte mask and the source of its value (the cache, or the
store it forwarded from). ``observed`` is set at the end of a cycle with an
invalidate of the load's line, for a load whose ``searched`` bit is set and
for the load in M in that cycle. When a pass is cancelled, both bits are
cleared at the end of its W, and the load is left out of both searches in
that W cycle, because it will search again on its retry. A load that
completed keeps both bits until it commits or is killed.

Store-to-load violation
~~~~~~~~~~~~~~~~~~~~~~~

A store searches the load queue in its M cycle. It finds every load younger
than it that has ``searched`` set at the start of that cycle, shares a byte
with the store, and took its value from the cache or from a store older than
this one. A load that forwarded from a store younger than this one read the
newer value and is not found. A store with an exception makes no search.

Because the store's address is written at the end of its A and ``searched``
is set at the end of the load's M, every load either sees the store in its
own forwarding search or is found by the store's search. For example, a store
in A and a younger load in M in the same cycle miss each other in that cycle,
and the store's search in the next cycle finds the load.

Load-to-load order
~~~~~~~~~~~~~~~~~~

Two loads of the same bytes must not see values out of program order. Every
pass without an exception also searches in its M cycle for loads younger than
it that share a byte with it and have both ``searched`` and ``observed`` set
at the start of that cycle. Such a load read the line before it left the
cache, so it may hold an older value than the one this pass is about to read.
The search is conservative, and a found load may in fact hold the right
value.

Violation report
~~~~~~~~~~~~~~~~

Each search that finds loads names the oldest one it found. The report comes
in the cycle after the search, so a store's report comes with its completion
and a load pass's report in its W. At most one load is reported a cycle. When
the store's and the load's search find loads in the same cycle, the older of
the two is reported, since refetching it also removes the younger.
``rq_lsu_evt_viol_st`` or ``rq_lsu_evt_viol_ld`` comes with the report and
names the search that found it. When both searches name the same load, only
``rq_lsu_evt_viol_st`` is raised. A load can be reported more than once.

The core must not commit a reported load. When the load reaches commit, the
core refetches from it by a flush. A store's completion comes in the same
cycle as its report and the core commits the store no earlier than the next
cycle, so neither the store nor a load younger than it can commit before the
core has the report. Note that the report that comes with a store's
completion can name a load that the other search found.

Fences
~~~~~~

A fence takes a fence-queue entry at allocation and records the load-queue
and store-queue tails. The unit sees only the four fence bits. The core sends
FENCE.TSO, and a FENCE with an ``fm`` field it does not know, with all four
bits set, so they act as the full fence.

A fence clears at the end of the first cycle after its allocation cycle in
which all of these hold, counting the commits and the drain of that cycle:

* every older fence cleared in an earlier cycle,
* with the predecessor-read bit, every older load has committed,
* with the predecessor-write bit, every older store has been taken by the
  cache.

Its completion goes out in the next cycle, and its entry is freed at the end
of that cycle. Fences therefore complete in program order, at most one a
cycle, and the fence queue frees from its head. A fence allocated in cycle D
completes in D+2 at the earliest. For example, a ``fence r,r`` whose last
older load commits in cycle C completes in C+1.

A fence with the successor-read bit holds every younger load whose M cycle
comes before the fence's completion cycle. So a load in M in cycle ``m`` is
held when some older fence with that bit has not completed in ``m`` or
earlier. A held pass is cancelled and the load waits for the fence. Younger
stores need nothing, because they are written only after they commit.

Drain
~~~~~

A store taken by the cache in cycle Y is seen by every load whose M cycle
comes after Y, through the cache. A load in M in cycle Y still finds the
store's entry and forwards from it or waits for it. A load in A in Y does not
find the entry in its M, and the cache data it gets includes the store.

Waiting and retry
-----------------

A load whose pass is cancelled without an exception waits in the load queue
from the cycle after that W for one reason.

.. list-table::
   :header-rows: 1

   * - Reason
     - Set when
     - Ready to retry in cycle N when
   * - line
     - the cache answered miss
     - a refill notification of the load's line came in a cycle from the W
       of the pass to N-1
   * - any
     - the cache answered nack
     - always
   * - store
     - the youngest older overlapping store covered only part of the load
     - that store was taken by the cache in N-1 or earlier
   * - fence
     - an older fence with the successor-read bit held the load in M
     - every older fence with that bit completed in N or earlier

Readiness for the store and fence reasons is a level compare of queue
pointers, checked every cycle. A store written or a fence completed while the
load is still in M or W is therefore not missed (see LR-3 in the design
review). Once ready, a load stays ready until it retries. A waiting load is
ready in the cycle after its W at the earliest.

A retry needs the A slot, and a new load from Randers-IQ cannot be turned
away, so the unit reserves the slot two cycles ahead.
``rq_lsu_ld_slot_free`` is low in every cycle in which some load is ready to
retry, including the cycle in which that load enters A, and high otherwise.
In a cycle K in which ``rq_lsu_ld_slot_free`` was low in K-2, the oldest load
that is ready to retry in K enters A, and ``rq_lsu_evt_retry`` is high. When
none is ready, the slot goes unused. A retry enters A in no other cycle. The
retry then passes through A, M and W like a first pass, with its stored
address, so it makes no address add and no new checks.

As a bound, a load that is ready to retry in cycle N enters A in N+2 unless a
load older than it is ready to retry in N+2. In general it enters A by N+2+K,
where K is the number of retries of older loads that enter A from N+2 until
it does. For example, a load nacked in its first pass is ready from A+3. Its
retry can enter A in A+3 when that slot was already reserved and no older
load takes it, and enters in A+5 when the load reserves the slot itself.

Exceptions
----------

The checks are made in A on the effective address. A misaligned access has
an address that is not a multiple of its size. An access fault has any
effective-address bit at or above ``PADDR_W`` set. When both hold, the
misaligned cause is given.

.. list-table::
   :header-rows: 1

   * - Cause
     - Load
     - Store
   * - address misaligned
     - 4
     - 6
   * - access fault
     - 5
     - 7

A faulting load makes no cache request and no search. Its first pass raises
the cancel and the completion with the cause and the effective address in W,
and the load gets no wakeup and no writeback. A faulting store completes with
its cause and address in A+2, writes nothing into its entry, makes no search,
is never forwarded from and is never written to the cache. The core takes the
exception at commit with a flush.

Branches, flush and reset
-------------------------

A resolve, mispredict or flush in cycle C applies to every op in the unit in
C, to the allocation slots of C, and to the op that arrives in A in C+1. That
op was on Randers-IQ's port in C with a mask that did not yet show C.

* A correct resolve of ``t`` clears bit ``t`` from every mask in the unit.
* A mispredict of ``t`` kills every op whose mask holds ``t``. Killed ops are
  the youngest part of each queue, so each tail moves back to the oldest
  killed entry. In a cycle in which a mispredict kills a queue entry, every
  valid allocation slot also carries ``t`` and is killed, and the core must
  keep to this.
* A flush applies the commits of its cycle first. It then kills every
  uncommitted load, store and fence, every op in the pipes, the allocation of
  its cycle and the op that arrives in A in the next cycle. The load and
  store tails go back to the oldest uncommitted entry.

Committed stores are never killed, and they go on draining through a
mispredict or a flush. A store write that is being offered stays offered.

In the cycle C of a mispredict or flush, the outputs of C (cancel, wakeup,
completions, report, events and cache request) may still name ops that C
kills, and the core ignores them. From C+1 on, no output names an op killed
in C, except the writeback. The writeback of a pass that completed without an
exception is made even when the load is killed or flushed in its W or WB
cycle. Its completion went out in W, so the core may already have committed
the load (LR-1 in the design review).

Reset
~~~~~

While ``rst_n`` is low, every output is low (``rq_lsu_alloc_ready``,
``rq_lsu_ld_slot_free``, cancel, wakeup, writeback valid, completions,
report, cache request, store write and events) and every input is ignored.
Reset empties every queue and pipe and sets every pointer to 0. Control state
is reset, and the unit starts correctly whatever its other registers hold.

Cycle 0 is the first cycle in which ``rst_n`` is sampled high. In cycle 0
``rq_lsu_alloc_ready`` and ``rq_lsu_ld_slot_free`` are still low, and they
are high from cycle 1. A bundle given in cycle 0 is not taken, and the first
allocation can be in cycle 1. Because ``rq_lsu_ld_slot_free`` was low in the
cycles before, no new load may be in A before cycle 3. In cycle 0 the cache
must not answer, since no request was made in the cycle before. Refill
notifications and invalidates in cycle 0 and later are allowed and have no
effect on an empty unit. A resolve, mispredict or flush in cycle 0 has no
effect.

The unit has one clock and one reset, so a reset of the unit alone is a reset
while the core and the cache keep running. It drops every op, including
committed stores that the cache has not yet taken, which are then lost.
``rq_lsu_dc_st_valid`` falls without a transfer, and the cache must accept
that in reset. Answers and refill notifications for requests made before the
reset are ignored. The core must drop every op it gave the unit before the
reset, as a flush does, and must commit none of them.

Events
------

Every event output is high for one cycle each time its event happens.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - High in
   * - ``rq_lsu_evt_fwd``
     - 1
     - W of a pass that completes by forwarding
   * - ``rq_lsu_evt_miss``
     - 1
     - W of a live pass that the cache answered miss
   * - ``rq_lsu_evt_nack``
     - 1
     - W of a live pass that the cache answered nack
   * - ``rq_lsu_evt_retry``
     - 1
     - A of a retry
   * - ``rq_lsu_evt_fence_hold``
     - 1
     - every cycle in which some load waits for a fence and is not ready to
       retry
   * - ``rq_lsu_evt_viol_st``
     - 1
     - the cycle of a report whose load the store search found
   * - ``rq_lsu_evt_viol_ld``
     - 1
     - the cycle of a report whose load the load search found
   * - ``rq_lsu_evt_stall_lq``
     - 1
     - every cycle with ``rq_lsu_alloc_valid[0]`` high and fewer than four
       free load-queue entries
   * - ``rq_lsu_evt_stall_sq``
     - 1
     - the same for the store queue
   * - ``rq_lsu_evt_stall_fq``
     - 1
     - the same for the fence queue

A live pass is one whose load was not killed before its W cycle. The miss
and nack events count the cache's answer, whatever the outcome of the pass. The stall events are decided from the same registered counts as
``rq_lsu_alloc_ready``. In cycle 0 every queue counts as full for them, as it
does for ``rq_lsu_alloc_ready``, so a valid slot in cycle 0 raises all three.

When events meet
----------------

.. list-table::
   :header-rows: 1

   * - In one cycle
     - Outcome
   * - a store in A writes its address and a younger load in M searches
     - the load does not see the store, and the store's search in the next
       cycle finds the load unless that load's pass is cancelled then, in
       which case it searches again and sees the store
   * - a store and a younger load both in A
     - the load's search in M sees the store
   * - a store in M searches and a younger load in M
     - the load sees the store in its own search and the store does not find
       it
   * - a store in M searches and a load it would find is in W and cancelling
     - the load is left out and searches again on its retry
   * - a load in M and an invalidate of its line
     - the load's ``observed`` bit is set at the end of M
   * - a load in W that is cancelling and an invalidate of its line
     - both bits are cleared at the end of W, and the retry reads the line
       again
   * - a load in A and an invalidate of its line
     - no effect, and the load's request in M comes after the invalidate
   * - a load in W answered miss and a refill notification of its line
     - the load is ready to retry from the next cycle
   * - two loads to one line that both miss, and one refill notification
     - the notification releases every load of that line answered miss in or
       before its cycle. A load answered miss after it needs a later
       notification, which the cache must send.
   * - a refill notification of a line for which several loads wait
     - all of them are ready from the next cycle. They retry oldest first,
       one in each reserved A slot, and each raises its own wakeup.
   * - a refill notification and an invalidate of the same line
     - both apply. Waiting loads of the line become ready, ``observed`` bits
       are set, and a retry may miss again.
   * - the cache takes a store and a load in M overlaps it
     - the load finds the entry and forwards from it or waits for it. The
       entry is freed at the end of the cycle. Whether the cache data of that
       load includes the store is free.
   * - the cache takes a store and a load in A
     - the load does not find the entry, and its cache data includes the
       store
   * - the cache takes a store and an invalidate of the same line
     - they do not interact in the unit. The store is part of memory from the
       end of the cycle and the invalidate sets ``observed`` bits as usual.
   * - the cache takes a store, a younger load in M forwards from it, and a
       remote write to that line follows
     - the cache sends an invalidate of the line no later than the remote
       write's cycle. That sets the load's ``observed`` bit, so an older load
       that later reads the remote value finds it and it is reported.
   * - a load waits for a store and the cache takes that store while the
       load is in M or W
     - the load is ready to retry from the cycle after its W
   * - a fence with the successor-read bit completes while a younger load
       it held is in W
     - the load is cancelled and is ready to retry from the next cycle
   * - a fence completes and a younger load is in A or M
     - the load is not held by that fence
   * - two fences could clear
     - the older clears first, and the younger clears no earlier than the
       next cycle
   * - a fence's last older load commits, or its last older store is taken
     - the fence clears at the end of that cycle and completes in the next
   * - a retry and a new load in A
     - cannot happen. A retry enters A only in a slot reserved by
       ``rq_lsu_ld_slot_free`` low two cycles earlier, in which the core must
       not present a load, and ``rq_lsu_ld_kill`` without
       ``rq_lsu_ld_valid`` is ignored, so it never reaches a retry.
   * - a store's search and a load's search both find loads
     - the older load is reported, and if both found the same load it is
       reported once
   * - a store's completion and a violation report
     - they come together, and the report may name a load found by the load
       search. The core commits the store no earlier than the next cycle.
   * - a violation report and the commit of the reported load
     - cannot happen. The search that found the load belongs to an older op
       that completes in the report cycle or later, so the load cannot have
       committed.
   * - commit and a mispredict of ``t``
     - both apply. A committed op carries no unresolved branch, so no commit
       names a killed op.
   * - commit and flush
     - the commits apply first, then every uncommitted op is dropped
   * - allocation and a commit, drain, fence completion or kill that frees
       entries
     - the bundle uses the tails of this cycle, and the freed entries count
       for ``rq_lsu_alloc_ready`` from the next cycle
   * - allocation and a mispredict of ``t``
     - every valid slot carries ``t``, is killed and takes no entry, and the
       index outputs are ignored
   * - allocation and a correct resolve of ``t``
     - bit ``t`` is cleared in the new entries
   * - allocation and flush
     - the bundle is dropped
   * - a mispredict of ``t`` and an op in A carrying ``t``, or an op that
       arrives in A in the next cycle with ``t``
     - the op is killed. A store writes nothing and a load makes no request.
   * - a resolve of ``t`` and an op that arrives in A in the next cycle with
       ``t``
     - bit ``t`` is cleared in that op
   * - a kill or flush of a load in the cycle its pass completes in W
     - the completion and wakeup may or may not come out. The writeback comes
       in the next cycle.
   * - a flush in the cycle after a load's W, with that load committed in
       the flush cycle
     - the writeback is made (LR-1)
   * - a flush and a store or load that was on Randers-IQ's port in the
       flush cycle
     - the op is dropped in A in the next cycle, so it cannot write an entry
       that a new allocation has taken (LR-4)
   * - the cache takes a store and a flush
     - the store is written, and the committed stores behind it keep
       draining
   * - a kill of a fence and its completion
     - the completion may come out, and the core ignores it
   * - the cache answers a request whose pass was killed
     - the answer is ignored. When the kill came in the W cycle itself, the
       miss or nack event may still come out.

Figures
-------

A testbench measures these figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - load that hits or forwards in full in its first pass
     - no cancel, value on the writeback port in A+3 (T+4)
   * - first pass that does not complete
     - cancel in A+2 (T+3)
   * - loads and stores taken with all hits, no waits and a cache that takes
       a store every cycle
     - one load and one store in every cycle, with ``rq_lsu_ld_slot_free``
       high throughout, over 20,000 cycles

Registers
---------

Software has no view of the unit. There are no software-visible registers,
so there is no register map and no register header.
