Fetch front end cover points
============================

The test plan's cover points of the front end sit in ``rq_fe_cover_points``,
which is bound into ``rq_fe`` in every top-level test. It reads the top's
ports and the unit ports of the fetch front end microarchitecture document
(the fix bus, the FTQ, return stack, BTB, TAGE and IFU ports and
``rq_ibuf_count``) and never a register inside a unit. The module works out
one helper bit per point at the falling edge of each cycle, when the
cycle's inputs and outputs are settled. Each point is then a ``cover
property`` on its helper bit, named as in the table below, and a plain
counter. Verilator counts the properties as user coverage, and every run
prints one ``COVER <name> <count>`` line per point when it ends.

A few points need state that has no port, so we rebuild it from the ports
by the rules of the interface specification:

- The commit and prefetch pointers. Both are set to the predict pointer by
  a fix (the commit pointer by a flush only). Between fixes the commit
  pointer steps by ``rq_fe_commit_blocks``, and the prefetch pointer steps
  one block a cycle while it is short of the predict pointer or fetch takes
  its block. The predict pointer is the train pointer plus
  ``rq_ftq_count``, with a lap bit counted from ``rq_ftq_tr_pop``.
- The return-stack top, as far as it names a block's push. It follows the
  actions on ``rq_ras_p1_*`` and ``rq_ras_fix_*``, restores the checkpoint
  kept per block on a fix, and becomes a committed position when
  ``rq_ras_tr_valid`` trains that block. A pop leaves it unknown, so the
  point counts only cases that are certain. The committed depth follows the
  trained actions and saturates at 16.
- The use-alternate counter, from 8 after reset, stepped by the training
  metadata on ``rq_tage_tr_*`` with each ``rq_tage_tr_apply``.
- The override of the block in P1. P1 holds a block when the arrays were
  read in the previous cycle, that cycle had no override and this one is no
  training write. Its next PC is compared with ``rq_btb_p1_cmp`` through the
  BTB's one-bit target compares, the return-stack top or the next chunk.
- A fetch waiting for a refill, from a taken miss (``rq_fe_ev_ic_miss``) to
  the next request or fix.

While the module was written, we compared the rebuilt values with the
design in runs of seed 1 under Verilator. The rebuilt commit and prefetch
pointers and the use-alternate counter agreed with the RTL's own registers
in every cycle of ``calls``, ``redirect``, ``random``, ``fr4_ftq_full``,
``ptr_wrap``, ``meet_commit_flush``, ``flush_first`` and ``answers``. The
rebuilt override outside apply cycles matched ``rq_fe_ev_override`` of the
next cycle in every cycle of ``calls``, ``redirect``, ``random``,
``meet_fix_override``, ``meet_ras_train``, ``ras_overflow`` and
``cover_retcall``. In the same runs the rebuilt top never named a push that
the RTL's top did not name (it names one in 96% to 100% of the cycles in
which the RTL's does). The refill wait was not compared in this way.

There is one point for each row of the table of events that meet in the
interface specification (section When events meet) and one for each other
case the test plan names. Every point must be hit in the coverage run, and
``make coverage BLOCK=fe`` fails when one is not. The tests named
``cover_*`` were written for points that the other tests hit only by chance
of their random traffic or not at all, and each of them fails when its own
points are not hit during the run.

Two rows are seen through their nearest port. A training read that waits
for P0 is counted only for blocks whose TAGE update is due
(``rq_tage_tr_write``), because the BTB's decision has no port. The row on a
full instruction queue counts cycles in which a block waits in the FTQ, the
queue holds more than 12 instructions and no request is made.

Coverage run
------------

``make coverage BLOCK=fe`` builds the testbench under Verilator with line,
branch and user coverage (``dv/cov/fe_coverage.vlt`` turns it off outside
``rtl/fe``, ``rtl/ram`` and the cover module) and runs the whole front-end
regression list. Runs listed in ``dv/fe/known.list`` or
``dv/cov/fe_known.list`` that fail are reported with their reason and left
out, and every other run must pass. Line and branch points of ``rtl/fe``
and ``rtl/ram`` must each reach 90%. Points that no legal run can reach
would go in ``dv/cov/fe_exclusions`` with their reason, and there are none.

Verilator's random start would give the bus-functional models' outputs a
nonzero value before the first reset, so the coverage runs start every
variable at zero. The runs draw their random numbers from Verilator's own
generator and so see other traffic than the simulator's runs of the same
seed.

.. list-table:: Figures of ``make coverage BLOCK=fe`` (``JOBS=3``)
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - line points of ``rtl/fe`` and ``rtl/ram``
     - 90% or more
     - 877 of 877, 100.0%
   * - branch points of ``rtl/fe`` and ``rtl/ram``
     - 90% or more
     - 318 of 318, 100.0%
   * - exclusions
     -
     - none
   * - cover points hit
     - all
     - 60 of 60
   * - runs
     -
     - 60 passed, 1 known to fail (``fe.fr5_redirect_train.1``, see ``dv/cov/fe_known.list``)
   * - whole step on 8 cores
     - about 5 minutes
     - 75 s

Cover points
------------

The test column names one run of the regression that hits the point in the
coverage run. Most points are hit by several runs.

=============================  ===================================================================================  ====================
Cover point                    Event                                                                                Test
=============================  ===================================================================================  ====================
cover_meet_flush_redirect      flush and redirect in one cycle                                                      meet_flush_redirect
cover_meet_fix_early           backend fix applied while an early redirect is due                                   meet_fix_early
cover_meet_fix_inflight        backend fix applied with a block in P1 and instructions in the queue                 meet_fix_inflight
cover_meet_answer_rewind       taken miss, nack or error of a block answered while the next block is requested      meet_answer_rewind
cover_meet_fix_override        fix applied while P1 would override                                                  meet_fix_override
cover_meet_write_p0            fix applied in a training write cycle                                                meet_write_p0
cover_meet_read_p0             fix applied while a training read is due, and P0 reads first                         meet_read_p0
cover_meet_train_p0            P0 held by a training read or write (``rq_fe_ev_stall_train``)                       meet_train_p0
cover_meet_refill_now          taken miss with the refill of its line in the answer cycle                           meet_refill_now
cover_meet_refill_drop         backend fix applied while fetch waits for a refill                                   meet_refill_drop
cover_meet_commit_redirect     commit count and a redirect in one cycle                                             meet_commit_redirect
cover_meet_commit_flush        commit count and a flush in one cycle                                                meet_commit_flush
cover_meet_ras_train           training of a block's push while P1 writes a checkpoint that names the push          meet_ras_train
cover_meet_early_answer        early redirect applied after a miss, nack or error answer of the next request        meet_early_answer
cover_meet_ibuf_full           queue without room for a block, a block waiting in the FTQ and no request            meet_ibuf_full
cover_early_cause0             early redirect, cause 0 (JAL not predicted taken)                                    early_cause0
cover_early_cause1             early redirect, cause 1 (JAL with another target)                                    early_cause1
cover_early_cause2             early redirect, cause 2 (cond branch with another target)                            early_cause2
cover_early_cause3             early redirect, cause 3 (return not predicted as one)                                early_cause3
cover_early_cause4             early redirect, cause 4 (taken slot holding no branch)                               early_cause4
cover_pred_cond                P1 predicts a block taken at a BTB slot of type cond                                 pattern
cover_pred_jump                as above, type jump                                                                  random
cover_pred_call                as above, type call                                                                  calls
cover_pred_ret                 as above, type return                                                                calls
cover_pred_ijump               as above, type indirect jump                                                         random
cover_pred_icall               as above, type indirect call                                                         cover_icall
cover_pred_retcall             as above, type return and call                                                       cover_retcall
cover_train_cond               a block is trained whose final end slot was predecoded as cond                       pattern
cover_train_jump               as above, jump                                                                       random
cover_train_call               as above, call                                                                       calls
cover_train_ret                as above, return                                                                     calls
cover_train_ijump              as above, indirect jump                                                              random
cover_train_icall              as above, indirect call                                                              cover_icall
cover_train_retcall            as above, return and call                                                            cover_retcall
cover_btb_insert               BTB training write of kind insert that writes a way                                  early_cause0
cover_btb_correct              as above, kind correct                                                               random
cover_btb_invalidate           as above, kind invalidate                                                            btb_alias
cover_tage_alloc               a TAGE entry is allocated (``rq_fe_ev_alloc``)                                       calls
cover_tage_alloc_fail          an allocation finds no entry (``rq_fe_ev_alloc_fail``)                               cover_useful_clear
cover_tage_tick_clear          every useful bit is cleared (``rq_fe_ev_useful_clear``)                              cover_useful_clear
cover_usealt_from_alt          weak provider that disagrees with the alternate, final direction from the alternate  redirect
cover_usealt_from_weak         as above, final from the weak provider                                               calls
cover_usealt_up                use-alternate counter steps up in training                                           calls
cover_usealt_down              use-alternate counter steps down in training                                         calls
cover_ras_overflow             committed push onto a stack that holds 16 entries                                    ras_overflow
cover_ras_fix_none             return stack repaired by a fix with action none                                      calls
cover_ras_fix_push             as above, action push                                                                early_cause3
cover_ras_fix_pop              as above, action pop                                                                 calls
cover_ras_fix_poppush          as above, action pop then push                                                       cover_retcall
cover_ftq_full                 32 live FTQ entries                                                                  fr4_ftq_full
cover_wrap_predict             P1 writes FTQ id 31                                                                  ptr_wrap
cover_wrap_fetch               the fetch pointer steps past id 31                                                   ptr_wrap
cover_wrap_prefetch            the prefetch pointer steps past id 31                                                ptr_wrap
cover_wrap_commit              the commit pointer steps past id 31                                                  ptr_wrap
cover_wrap_train               block 31 is trained                                                                  ptr_wrap
cover_ibuf_full                16 instructions in the queue                                                         meet_ibuf_full
cover_miss_then_hit            the first taken answer after a taken miss is a hit                                   fr2_miss_later
cover_nack_then_hit            the first taken answer after a taken nack is a hit                                   fr2_nack
cover_error_then_hit           the first taken answer after a taken error is a hit                                  fr2_error
cover_refill_then_hit          a request made after the refill ended its wait is answered with a hit                fr2_miss_later
=============================  ===================================================================================  ====================
