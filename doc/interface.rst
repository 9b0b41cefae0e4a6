Randers-IQ interface
====================

Randers-IQ renames up to four micro-ops a cycle and holds them in a 64-entry
issue queue until their sources are ready, then issues up to six a cycle on
six ports, oldest first on each port. This document specifies what is seen at
the ports of ``rq_top``. A testbench written from it, without the RTL, must
be able to predict or check every output. The block has no software-visible
registers, so there is no register map.

Everything runs on ``clk``. A cycle is named by the rising edge that ends it,
so "in cycle N" means sampled at the end of cycle N. Multi-slot buses are flat
vectors and slot ``i`` of a field of width ``W`` is bits ``[i*W +: W]``. Slot 0
is the oldest in program order.

Reset
-----

``rst_n`` is asynchronous and active low. The integrator releases it
synchronously to ``clk``. Cycle 0 is the first cycle in which ``rst_n`` is
sampled high. While ``rst_n`` is low, ``rq_disp_ready``, ``rq_rpt_valid``,
``rq_iss_valid``, ``rq_iss_kill`` and every event output are low, and every
input is ignored.

Reset leaves the block as a flush leaves it, with the reset map. Architectural
register ``x0`` is tag 0, ``x1`` to ``x31`` map to tags 97 to 127, and tags 1
to 96 are free. ``rq_disp_ready`` is low in cycles 0 and 1 and rises in cycle
2. The first tags handed out after reset are 1, 2, 3 and so on, in program
order, until the first commit or mispredict returns a tag.

The execution units, the load unit and commit must drop every op from before
a reset, as they do for a flush, and send no broadcast, cancel, refill,
resolve or commit for it, because their tags are handed out again after the
reset.

Dispatch
--------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_disp_valid``
     - in
     - 4
     - slot holds an op; valid slots are contiguous from slot 0
   * - ``rq_disp_ready``
     - out
     - 1
     - the block accepts a bundle in this cycle (a register)
   * - ``rq_disp_class``
     - in
     - 4 x 3
     - op class, see below
   * - ``rq_disp_rs1``, ``rq_disp_rs2``
     - in
     - 4 x 5
     - architectural sources, 0 reads ``x0``
   * - ``rq_disp_rd``
     - in
     - 4 x 5
     - architectural destination, 0 means no destination
   * - ``rq_disp_mask``
     - in
     - 4 x 16
     - branch mask, bit ``t`` set for every older unresolved branch ``t``
   * - ``rq_disp_ckpt``
     - in
     - 4 x 4
     - checkpoint tag of a branch op, ignored for other classes
   * - ``rq_disp_payload``
     - in
     - 4 x 64
     - opaque, returned unchanged on the issue port

A bundle transfers in a cycle in which ``rq_disp_ready`` and
``rq_disp_valid[0]`` are high. A valid pattern other than 0001, 0011, 0111 or
1111 is illegal. An op that does not use a source gives it as 0.

.. list-table::
   :header-rows: 1

   * - Code
     - Class
     - Port
   * - 0
     - alu
     - any of 0 to 3, chosen by the block
   * - 1
     - branch (takes a checkpoint)
     - 2
   * - 2
     - multiply
     - 3
   * - 3
     - divide
     - 3
   * - 4
     - load
     - 4
   * - 5
     - store (address and data sources)
     - 5

Codes 6 and 7 are reserved and must not be sent. Every branch op takes
checkpoint ``rq_disp_ckpt``, and the front end must give it a tag that is not
live. A tag becomes live when its branch leaves RN2, the cycle before the
branch's rename report, and stops being live when it is released (see Branch
resolve). The front end must treat it as taken from the cycle the branch is
dispatched. Ops younger than the branch, in the same
bundle or later, carry its bit in their mask. A branch does not carry its own
bit. An unconditional jump that cannot mispredict may be sent as an alu op.

``rq_disp_ready`` is a register. When the block cannot take a bundle that it
accepted, it holds it in a one-bundle skid register and lowers ready from the
next cycle until the skid register is empty again, so an accepted bundle is
never lost. The dispatch-to-issue latency is at least four cycles. A bundle
that transfers in cycle D is in RN1 in D, RN2 in D+1 and DS in D+2, is written
into the queue at the end of D+2, and an op of it can be on its port in D+4 at
the earliest.

Rename report
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_rpt_valid``
     - out
     - 4
     - slot ``i`` of a renamed bundle
   * - ``rq_rpt_new_tag``
     - out
     - 4 x 7
     - tag given to the op's ``rd`` (0 when ``rd`` is 0)
   * - ``rq_rpt_old_tag``
     - out
     - 4 x 7
     - tag that ``rd`` held before this op (0 when ``rd`` is 0)

Each renamed bundle is reported once, in the cycle after it leaves RN2, in the
same slots it was dispatched in. For a bundle that moves without stalls the
report is in D+2. Bundles are reported in program order. A bundle killed
before it leaves RN2 (by a mispredict or a flush) is never reported, and
reports due in the cycle after a flush are dropped. The old tag follows every
older rename on the surviving path, including older slots of the same bundle,
so four slots writing the same ``rd`` report the previous slot's new tag as
their old tag.

A source reads the tag given to the youngest older writer of that register on
the surviving path. Tag 0 is always ready, is never handed out, freed or
broadcast.

Issue ports
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_iss_valid``
     - out
     - 6
     - port ``p`` presents an op in this cycle
   * - ``rq_iss_ready``
     - in
     - 6
     - the unit behind port ``p`` takes whatever the port presents next cycle
   * - ``rq_iss_class``
     - out
     - 6 x 3
     - class code of the op
   * - ``rq_iss_rd_tag``
     - out
     - 6 x 7
     - destination tag, 0 for none
   * - ``rq_iss_rs1_tag``, ``rq_iss_rs2_tag``
     - out
     - 6 x 7
     - source tags, 0 for ``x0``
   * - ``rq_iss_mask``
     - out
     - 6 x 16
     - branch mask (see below)
   * - ``rq_iss_ckpt``
     - out
     - 6 x 4
     - the op's own checkpoint tag (branches)
   * - ``rq_iss_payload``
     - out
     - 6 x 64
     - payload as dispatched
   * - ``rq_iss_kill``
     - out
     - 6
     - the op that was on port ``p`` in the previous cycle is replayed

Ports are 0 ALU0, 1 ALU1, 2 ALU/branch, 3 mul/div, 4 load and 5
store-address. A store is issued with both its sources, the address and the
data. An op is "on its port" in the cycle its valid is high, cycle T below,
and the unit always takes it. ``rq_iss_ready[p]`` high in cycle N allows the
block to present an op on port ``p`` in N+1. With ready low in N, valid is
low in N+1. While a port's valid is low, its other issue outputs are 0.

Each port takes the oldest op bound to it whose sources are ready or
speculatively ready. Alu ops are bound to one of ports 0 to 3 at dispatch by a
balancing rule. The rule is the block's own, so a testbench must accept any of
the four, but a ready alu op is never held behind an idle port for ever.

An op's mask on the port is the mask held in the queue at the start of cycle
T. A correct resolve of checkpoint ``t`` in cycle T is therefore not yet
applied to it, and the unit must clear bit ``t`` in the mask it takes in T, as
it does for every mask it holds. A mispredict of ``t`` in T kills an op on its
port in T whose mask holds ``t``. The unit applies this itself.

Issue bound
~~~~~~~~~~~

An op waits at most one cycle for each older op bound to its port. Let R be a
cycle in which a queued op that has not issued has all its sources ready or
speculatively ready, and let K be the number of older ops bound to the same
port that are in the queue in R. If the port's ready is high and there is no
mispredict, load cancel or flush in R and in every later cycle until the op is
taken, the op is on its port by R+K+1. The oldest such op has K = 0 and is on
its port in R+1. The bound starts again after a cancel, because a cancel can
send an older op that has already issued back to waiting.

K is at most 63 with 64 entries, so such an op is on its port within 64 cycles
of becoming ready. The proof runs on an 8-entry queue in both builds, where K
is at most 7 and the bound is 8 cycles (``make formal``, run ``iqsel.bound``).

Wakeup timing
-------------

Every tag that an op produces becomes ready in an effective cycle E. A
dependent can be on its port in E+1 at the earliest, so it is never on its
port before E+1 for any source.

.. list-table::
   :header-rows: 1

   * - Producer
     - E
     - Speculative
   * - alu or branch op with a destination on port 0, 1, 2 or 3 in T
     - T
     - when the producer issued on a speculative source
   * - multiply on port 3 in T
     - T+2
     - as above
   * - load on port 4 in T
     - T+2
     - always, until T+3 ends without a cancel
   * - divide, tag on ``rq_div_wb_tag`` in cycle X
     - X+1
     - never
   * - refill, tag on ``rq_refill_tag`` in cycle X
     - X+1
     - never

So a chain of dependent alu ops issues one op a cycle with no bubble, and a
load's dependent is on its port exactly three cycles after the load when
nothing older competes for its port and its port is ready. The execution units
must make a result readable by E+1.

A tag that becomes ready in E counts for a dependent anywhere in the block from
E on: in the queue, in DS, or in RN2 in the cycle it reads the busy table. A
broadcast in the same cycle as the dependent's busy read is not missed.

External tag buses
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_div_wb_valid``, ``rq_div_wb_tag``
     - in
     - 1, 7
     - divider result tag
   * - ``rq_refill_valid``, ``rq_refill_tag``
     - in
     - 1, 7
     - load refill tag after a miss

A divide on its port in T may broadcast in T+2 or later, once. A refill
follows the cancel of its load, in the cycle after the cancel or later, once.
Tag 0 is never broadcast. A unit must not broadcast the tag of an op that was
killed, by a port kill, a mispredict, a flush or a reset of the block, from
the cycle after the kill.

Load speculation and replay
---------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_ld_cancel_valid``
     - in
     - 1
     - the load on port 4 three cycles earlier missed
   * - ``rq_ld_cancel_tag``
     - in
     - 7
     - that load's destination tag

Dependents of a load wake as if it hits. The load unit knows hit or miss in
T+3 and then either stays silent, which confirms the load at the end of T+3,
or raises the cancel with the load's destination tag. A cancel that does not
match the load that was on port 4 in T (none, killed, another tag) is ignored.

A cancel in cycle C undoes every readiness that depends, directly or through
other ops, on the cancelled load.

* Ops still waiting in the block become pending again and issue later, after
  the refill wakes their sources again. Their age is unchanged.
* An op granted in C that depended on the load is not presented in C+1, and
  its port presents nothing in that cycle.
* An op on its port in C that depended on the load gets ``rq_iss_kill`` on its
  port in C+1. The unit must drop it as it drops a mispredicted op: no branch
  resolve, no external broadcast and no completion. The block issues it again
  later.
* Ops that did not depend on the load are not affected.

An op on its port in cycle T can still depend only on a load whose cancel
falls in T itself, because every older load has been confirmed or cancelled by
then. So ``rq_iss_kill`` in T+1 is the last word on it. A load that is
itself killed this way gives no cancel and no refill.

Branch resolve
--------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_br_valid``
     - in
     - 1
     - a branch resolves in this cycle
   * - ``rq_br_mispredict``
     - in
     - 1
     - it was mispredicted
   * - ``rq_br_tag``
     - in
     - 4
     - its checkpoint tag

At most one branch resolves a cycle, no earlier than the cycle after it was on
its port, and never after it was killed. A resolve for a tag that is not live
is ignored.

A correct resolve of ``t`` clears bit ``t`` from every mask in the block,
including masks dispatched in the same cycle, and releases checkpoint ``t``.
The front end may reuse ``t`` from the next cycle.

A mispredict of ``t`` in cycle M kills every op in the block whose mask holds
``t``, including a bundle that transfers in M. The map is restored to its
state just after the branch. Checkpoint ``t`` and every checkpoint whose
branch holds ``t`` in its mask are released. Every tag given to a killed op
returns to the free list, including the tags taken by a bundle in RN1 or RN2,
and can be handed out again from M+3. Ops on their ports in M are killed by
their units.
``rq_disp_ready`` may be high again in M+1.

No port presents an op whose mask holds ``t`` in M+1. Two kinds of op could
otherwise reach a port then, and each is dropped as follows.

.. list-table::
   :header-rows: 1

   * - Op
     - What the port shows in M+1
     - Dropped by
   * - granted in M, its mask holds ``t``
     - no op, so ``rq_iss_valid`` of its port is low in M+1. A multiply or
       load makes no broadcast and takes no load shadow slot.
     - the block, because the kill wins over the grant
   * - on its port in M, its mask holds ``t``
     - the op granted in M, if there is one. The killed op is never
       presented again.
     - its unit, in M, as for every op on its port in M whose mask holds ``t``

For example, if a load with bit 3 in its mask is granted in M and an add with
bit 3 is on port 0 in M, a mispredict of 3 in M leaves port 4 idle in M+1,
and port 0 shows in M+1 only an op granted in M that does not carry bit 3.
Every op on a port in M+1 survived the mispredict. ``rq_iss_kill`` in M+1
concerns only a cancel in M (see When events meet).

Commit
------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_cmt_valid``
     - in
     - 4
     - slot ``i`` commits an op; contiguous from slot 0
   * - ``rq_cmt_rd``
     - in
     - 4 x 5
     - its destination register
   * - ``rq_cmt_new_tag``
     - in
     - 4 x 7
     - its new tag, as reported
   * - ``rq_cmt_old_tag``
     - in
     - 4 x 7
     - its old tag, as reported

Ops commit in program order, only after they have been reported, have
completed, and can no longer be killed. A commit with ``rd`` of 0 has no
effect. Otherwise the committed map takes the new tag and the old tag is
freed. A tag freed by a commit in cycle C can be handed out again from C+3,
because the free list picks in two stages, at most four tags a cycle.

Flush
-----

``rq_flush`` high in cycle F drops every op in the block, including a bundle
transferring in F and ops granted in F. The execution units drop every op
that was on a port in F or earlier. The commits of cycle F are applied first.
The map is then the committed map, every tag not in it except tag 0 is free,
every tag is ready, and every checkpoint and load shadow is released. No
report, issue valid or kill about an op from before the flush appears after F.
``rq_disp_ready`` is low in F+1 and F+2 and rises in F+3.

Split build
-----------

The two builds have the same ports and the same rules. They differ only in
where an op may wait in the queue, which shows in the stall events and in
timing under load. The split build divides the 64 entries into three regions.

.. list-table::
   :header-rows: 1

   * - Region
     - Entries
     - Compared bits
     - Pending source tags it accepts
   * - R5
     - 0 to 15
     - 5
     - below 32
   * - R6
     - 16 to 31
     - 6
     - below 64
   * - R7
     - 32 to 63
     - 7
     - all

A source is pending while it is not ready or only speculatively ready. An op
needs the region of its widest pending source tag, and R5 when it has none. It
is placed in the narrowest region of that width or wider that has a free entry
after the older ops of its bundle have been placed. The first op of a bundle
that finds no room stops there with every younger op, and
``rq_evt_stall_region`` reports the region it needs. The full build has one
region of 64 entries that accepts all tags and reports its stalls as R7.

Events
------

Every event output is a register. ``rq_evt_renamed`` counts the reports
given in the same cycle. Every other event describes the previous cycle.
``rq_evt_mispredict`` and ``rq_evt_replay`` stay low for a mispredict or
cancel in a flush cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``rq_evt_renamed``
     - 3
     - ops reported in this cycle
   * - ``rq_evt_issued``
     - 6
     - port ``p`` presented an op in the previous cycle
   * - ``rq_evt_stall_region``
     - 3
     - DS held an op that found no room; bit 0, 1 or 2 for the narrowest
       region the op may use (R5, R6, R7); the full build uses bit 2
   * - ``rq_evt_stall_tags``
     - 1
     - RN1 held a bundle for lack of free tags
   * - ``rq_evt_stall_recover``
     - 1
     - dispatch ready was held low by the rebuild after a flush or reset
   * - ``rq_evt_replay``
     - 1
     - a cancel took effect
   * - ``rq_evt_mispredict``
     - 1
     - a mispredict took effect
   * - ``rq_evt_flush``
     - 1
     - a flush took effect

When events meet
----------------

.. list-table::
   :header-rows: 1

   * - In one cycle
     - Outcome
   * - a tag becomes ready (E) and an op reads it in RN2 or holds it in DS
     - the op sees it ready, speculative if the producer was
   * - a grant and a cancel of a load the granted op depends on
     - the cancel wins, the op is not presented and waits again
   * - a grant and a mispredict of a bit in the op's mask
     - the kill wins, and the op is not presented in the next cycle
   * - a mispredict of ``t`` and a cancel
     - both apply; killed ops are gone, survivors that depended on the load
       wait again, and a cancel of a load that the mispredict kills has no
       effect
   * - a correct resolve of ``t`` and a dispatched op carrying ``t``
     - the op's mask loses ``t``; a later reuse of ``t`` does not touch it
   * - a correct resolve of ``t`` and an op on its port with ``t``
     - the unit clears ``t`` from the mask it took
   * - a mispredict that kills an op on its port and a cancel it depends on
     - the order is free: ``rq_iss_kill`` may or may not follow, and the unit
       drops the op either way
   * - a port kill and a resolve of the killed branch
     - the unit gives no resolve; the block ignores one for a tag that is not
       live
   * - four slots with the same ``rd``
     - the map ends with slot 3's tag, each slot's old tag is the previous
       slot's new tag
   * - a commit freeing tag ``p`` and the tag pick
     - ``p`` can be handed out from the third cycle after the commit
   * - a flush and anything else
     - the flush wins, after that cycle's commits
   * - ``rq_iss_ready`` low and a ready op
     - the op waits in the queue, unchanged
