Design review
=============

The issue engine's plan was reviewed before any RTL was written, by
reviewers who had only the requirements and the plan and who worked concrete
cases through it. A second reading of the plan later added two cases (SR
rows). Every row below was fixed in the plan or the specification before the
RTL. The last column names the tests and runs that cover the case. Every one
of them passes, in both builds where the case applies to both. The ``tb_fl``
tests run in the ``fl`` unit bench of ``make unit``, and the checkers are
bound into every top-level run.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The map is read in RN1 and written in RN2, so the next bundle reads a
       stale tag for a register the previous bundle writes. It issues early
       and a tag is later freed twice.
     - high
     - Map read and write in the same RN1 cycle. Only the in-bundle bypass is
       left for RN2.
     - ``raw_waw``, every ``spike_prog`` run
   * - DR-2
     - A DS stall holds RN2 and RN2 repeats its map write, checkpoint copy and
       rename report, so a bundle is reported twice.
     - high
     - One-time actions happen only in the cycle a bundle leaves its stage.
       A held stage repeats only its snoops.
     - ``stall``
   * - DR-3
     - A registered ready cannot see a stall decided in DS, so the bundle
       accepted in the first stall cycle is lost.
     - high
     - One-bundle skid register ahead of RN1. Ready means the skid is empty.
     - ``stall``, ``backpressure``
   * - DR-4
     - An 8-tag buffer behind a two-stage pick gives 2.67 tags a cycle, below
       the 3.8 ops a cycle target.
     - high
     - 16-tag buffer, refilled whenever buffer and pick stages hold at most
       twelve tags, decided from registers.
     - ``mix`` in both builds, ``fl_sustained`` in ``tb_fl``
   * - DR-5
     - Allocation vectors cleared only on a correct resolve. A reused
       checkpoint that mispredicts again frees tags that are live.
     - high
     - Every release clears the vector and the live bit. Killed ops make no
       adds and no checkpoint writes.
     - ``ckpt_reuse``, ``fl_resolve_clear`` and ``fl_mispredict_not_live``
       in ``tb_fl``
   * - DR-6
     - A correct resolve of ``t`` in the cycle an op carrying ``t`` is renamed
       leaves bit ``t`` behind, and a later reuse of ``t`` kills or frees the
       wrong thing.
     - high
     - A resolve clears its bit in every mask written that cycle, and its
       vector ends empty whatever is added that cycle.
     - ``resolve_reuse``, ``fl_resolve_clear`` in ``tb_fl``
   * - DR-7
     - A branch issued on a speculative source resolves before its replay
       kill, and a killed divide or load later broadcasts.
     - high
     - The port kill binds the execution units as a mispredict does. The block
       ignores a resolve for a tag that is not live.
     - ``ldmiss_deps``; the execution models obey the kill in every test
   * - DR-8
     - A confirm clears stored vectors but not vectors written in the same
       cycle, so a reused slot later cancels a finished producer and the
       queue deadlocks.
     - high
     - Confirm and cancel mask every next-state vector and every broadcast's
       vector in their own cycle.
     - ``replay_b2b`` under the cycle watchdog, ``rq_bsy`` and ``rq_stq``
       checkers (no vector holds the bit of a slot that is not live)
   * - DR-9
     - The flush rebuild frees tags that already sit in the tag buffer, so a
       tag is handed out twice.
     - high
     - Flush and reset empty the buffer and both pick stages.
     - ``flush_full_buffer``, ``flush_low_free``, ``fl_flush_nearly_empty``
       in ``tb_fl``, the testbench's register-state check
   * - DR-10
     - Split build. An R5 entry keeps the low bits of a ready wide tag and is
       woken by an unrelated broadcast.
     - high
     - The CAM field holds a pending source only. A ready source is written as
       0 and a match updates a pending source only.
     - ``split_wide_ready``, the ``rq_iq`` checker's partitioned-match
       assertion in every split run, the split ``tb_iqsel`` run
       (``iqsel_split`` in ``make unit``)
   * - DR-11
     - The wakeup-select loop as first planned was 27 to 31 gate levels with
       input pins inside it, estimated at 2.4 to 3.0 ns.
     - high
     - Buses 4 to 7 compared a cycle early into registered match bits. Port
       ready, cancel and kill act at the issue-register load. Payload read in
       IS.
     - ``make synth BUILD=full`` (loop +422.3 ps) and ``make synth
       BUILD=split`` (loop +313.3 ps)
   * - DR-12
     - A unit-by-unit layout splits the loop across ``rq_iq`` and ``rq_sel``
       and no run times it.
     - medium
     - ``rq_iq`` and ``rq_sel`` are always laid out together.
     - ``make pnr BUILD=full`` lays the pair out together at 64 entries
       (+178.4 ps setup slack at the slow corner)
   * - DR-13
     - The reset map gave ``x0`` tag 96, which was also free.
     - low
     - ``x0`` is tag 0, ``x1`` to ``x31`` are tags 97 to 127, tags 1 to 96
       are free.
     - ``reset_mid``, ``fl_reset_order`` in ``tb_fl``
   * - SR-1
     - A branch is killed in RN2 before its checkpoint is live, while a
       younger op of its bundle already added a tag to its allocation vector.
       The mispredict returns that tag from the older checkpoint's vector
       only, so the stale copy later frees the tag while it is mapped.
     - high
     - A mispredict removes the returned tags from all sixteen allocation
       vectors, live or not.
     - ``ckpt_rn2_kill``, ``fl_mispredict_not_live`` in ``tb_fl``, the
       ``rq_ckpt`` checker
   * - SR-2
     - A divide is on its port in the cycle its branch ``t`` resolves
       correctly. Its mask on the port still holds ``t``, the divider keeps
       it, and a later mispredict of a reused ``t`` kills the divide, which
       never broadcasts.
     - high
     - The specification makes the execution unit clear a resolved bit from
       every mask it holds, including the op it takes in the resolve cycle.
     - ``resolve_on_port``; the execution models keep and clear masks as the
       specification says

Load-store unit
---------------

The load-store unit's architecture was reviewed before any of its RTL was
written, by a reviewer who had only the requirements, the architecture
description and the issue engine's interface specification, and who worked
concrete cases through the whole unit. The cases found sound include a store's
address write against a load search in the same cycle, violations with
forwarding sources older and younger than the store, an invalidate meeting a
load in each stage, a refill in the W cycle, a drain during a load's M cycle,
pointer wrap and mispredict rollback. Every row below was fixed in the
architecture before the RTL, and the specification in ``lsu_interface.rst``
carries the fix. The tests in the last column run as ``make test BLOCK=lsu
TEST=<name>``, and each of them passes on seeds 1 to 3.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - A load hits and completes in W. In the next cycle the core commits it
       and flushes for a later trap, and the flush drops the writeback
       register, so the committed load's destination is never written.
     - high
     - A kill or flush never drops the writeback register. Writing a killed
       load's destination is harmless, since its tag stays not ready until
       its next producer broadcasts.
     - Directed test ``lr1_wb_flush``
   * - LR-2
     - Allocation ready needed one free fence entry, but all four slots may
       be fences (``fence r,rw; fence rw,rw; lw; fence r,rw``). A fence is
       overwritten, never completes, and the reorder buffer hangs.
     - high
     - Eight fence entries, and allocation ready needs four free in each
       queue.
     - Directed test ``lr2_fence_bundle``
   * - LR-3
     - A load in M sees fence F pending while the cache takes F's last older
       store and F clears. The load records the fence reason a cycle after
       the release and waits for ever.
     - high
     - Readiness for the fence and store reasons is a level compare of
       pointers, checked every cycle.
     - Directed test ``lr3_fence_race``
   * - LR-4
     - A flush comes while a store is on the issue port. A new store takes
       the same entry in the next cycle, and the flushed store arrives in A
       and overwrites it, so younger loads forward its data and its
       completion names a reused id.
     - medium
     - A flush, like a resolve or mispredict, also applies to the op that
       arrives in A in the next cycle.
     - Directed test ``lr4_flush_port``
   * - LR-5
     - A younger fence with nothing pending clears first and frees an entry
       in the middle of the fence queue. The tail reaches the older fence's
       entry and the next fence overwrites it.
     - medium
     - A fence also waits for every older fence, so fences clear in program
       order and the queue frees from its head.
     - Directed test ``lr5_fence_order``

Fetch front end
---------------

The fetch front end's architecture was reviewed before any of its RTL was
written, by reviewers who had only the requirements and the architecture
description, and who worked cases through it: wrong paths through the
return stack, a miss with the next request in flight, the override chain's
gate levels, a full FTQ meeting training, and a redirect meeting training.
Every row below was fixed in the architecture before the RTL, and the
specification in ``fe_interface.rst`` carries the fix. A second reading of
the specification itself, once written, found twelve gaps (among them a
full FTQ after a redirect that starved training, references written in the
cycle their push was trained, and a refill after a dropped wait), and the
specification was mended before the tests were final. The tests in the
last column run as ``make test BLOCK=fe TEST=<name>``, and each of them
passes on seeds 1 to 3.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-1
     - f calls g and g calls h. A wrong path in h pops two entries and
       pushes over g's, and a redirect that restores only the pointer and
       the top entry leaves g's return with the wrong address. At depth 16 a
       wrong-path call destroys the outermost return.
     - high
     - A committed stack updated at training and one speculative push per
       FTQ entry with a link to the top below it. Each entry keeps a
       checkpoint of the top, and a trained push turns every reference to
       it into its committed position in the same cycle.
     - ``calls`` (2,002 wrong paths that pop two or more and push, none of
       9,026 returns wrong), ``ras_overflow``, ``meet_ras_train``,
       ``pred_ras_swaps``, the prediction checker's whole-stack model in
       every test, and the ``fe_ras`` proof against an ideal stack
   * - FR-2
     - Block A misses while block B's request is already out. B's hit comes
       back and is written, so B reaches decode before A.
     - high
     - A's miss, nack or error discards B's answer, returns its queue
       credits and rewinds fetch to A. An early redirect discards the answer
       of the request made in its cycle.
     - ``answers``, ``fr2_miss_now``, ``fr2_miss_later``, ``fr2_nack``,
       ``fr2_error``, ``meet_answer_rewind``, ``meet_early_answer``
   * - FR-3
     - The override chain as first planned, with a 38-bit compare after the
       target select, is about 24 to 26 gate levels at the slow corner, and
       the early redirect adds predecode and an add after the cache data.
     - high
     - The override ends at the P0 PC register, the hash runs in P0, and
       the override selects one-bit compares made in parallel. The early
       redirect is registered, so its new path is at decode in X+5.
     - ``make synth BLOCK=fe``: override 1,740.3 ps (+671.5 ps), early
       redirect +1,523.4 ps; ``early_cause0`` to ``early_cause4`` check X+5
   * - FR-4
     - The FTQ is full with block B in P1, training takes the arrays, and B
       leaves P1 with the training rows on the macro outputs.
     - medium
     - P0 reads only when the FTQ has room for the blocks in P0 and P1, and
       the history P0 uses is chosen by whether P1 holds a block.
     - ``fr4_ftq_full``, the ``fe_tage`` unit testbench (a lookup after a
       training write, bit for bit), the checker's assertion that P1 never
       writes a full FTQ, and the prediction checker, which compares every
       P1 prediction of every test with the reference predictor
   * - FR-5
     - A redirect arrives while training of a mispredicted block takes the
       arrays for two cycles, so the new path reaches decode in C+6.
     - medium
     - Training starts no read in the cycle in which P0 reads the first
       block after a redirect, and a training write already due goes first,
       for C+5.
     - ``redirect`` (every redirect, C+4 or C+5 with a write),
       ``fr5_redirect_train``, ``meet_write_p0``, ``meet_read_p0``, and
       the ``fe_progress`` proof that a committed block is trained within
       three cycles plus one per fix
