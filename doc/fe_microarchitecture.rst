Fetch front end microarchitecture
=================================

This is the unit contract of ``rq_fe``: what each unit holds and does, in
which cycle, and the ports between units. The behaviour at the block's own
ports is in the fetch front end interface document. Widths below use
``VPC_W = PC_W - 2`` (a word PC), ``ID_W = log2(FTQ_ENTRIES)``,
``N0 = log2(T0_ROWS)``, ``NT = log2(TAGE_ROWS)`` and ``NS = log2(BTB_SETS)``.
Shared codes are in ``rtl/fe/rq_fe_defs.vh`` and the hashes in
``rtl/fe/rq_fe_hash.vh``.

Stages
------

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - P0
     - ``rq_fe_bpu``
     - PC select, hashes, array reads, micro-BTB search
   * - P1
     - ``rq_fe_bpu``
     - BTB hits by slot, TAGE directions, return-stack top, first taken slot, override, FTQ write, history and stack update, micro-BTB update
   * - F1
     - ``rq_fe_ifu``
     - cache request, from P1 or the FTQ fetch pointer
   * - F2
     - ``rq_fe_ifu``
     - cache answer, predecode, cut by causes 0 and 3, PC + offset of every slot, instruction queue write, predecode types into the FTQ
   * - F3
     - ``rq_fe_ifu``
     - target compare for causes 1 and 2, early redirect registered
   * - D
     - ``rq_fe_ibuf``
     - decode port

Backend redirects and flushes are registered in ``rq_fe_bpu``; the early
redirect is registered at the end of F3. The cycle after is the apply cycle,
in which ``rq_fe_bpu`` drives the *fix bus* to every unit. The flush has
priority, then the backend redirect, then the early redirect.

Training runs in ``rq_fe_bpu``. The block at the FTQ's train pointer is
taken into registers, decided in the next cycle and, if it changes an array,
given a read cycle and a write cycle. The decision of the decide cycle is
registered, so the read and write cycles are known from registers at the
start of their cycle.

Arrays
------

.. list-table::
   :header-rows: 1

   * - Array
     - Rows x bits
     - Kind
   * - T0
     - 1,024 x 8
     - ``rq_ram_sp``, two 512x8 macros
   * - T1, T2, T3, T4
     - 256 x 44, 48, 52, 56
     - ``rq_ram_sp``, one 256x64 macro each
   * - BTB ways 0 to 3
     - 256 x (``VPC_W`` + 18)
     - ``rq_ram_sp``, one 256x64 macro each
   * - useful bits
     - 4 x 256 x 4
     - flops in ``rq_fe_tage``
   * - BTB round-robin pointers
     - 256 x 2
     - flops in ``rq_fe_btb``
   * - micro-BTB, return stack, FTQ, instruction queue
     -
     - flops

A BTB way is ``{valid, tag[11:0], slot[1:0], type[2:0], target[VPC_W-1:0]}``
from the top bit down.

Unit ports
----------

Every unit also has ``clk`` and ``rst_n``. Directions are seen from the unit.
The fix bus is ``rq_bpu_fix_valid``, ``rq_bpu_fix_flush``,
``rq_bpu_fix_early``, ``rq_bpu_fix_id``, ``rq_bpu_fix_slot``,
``rq_bpu_fix_taken``, ``rq_bpu_fix_target`` (word PC) and
``rq_bpu_fix_oor`` (the target is out of range), all driven from registers.

rq_fe_tage
~~~~~~~~~~

Parameters ``T0_ROWS``, ``TAGE_ROWS``. Contains ``rq_fe_tage_table`` once per
tagged table (its array, the tag compare of the four entries and the row
update) and the T0 array.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_tage_rd_en``
     - in
     - 1
     - read every array (P0 lookup or training read)
   * - ``rq_tage_rd_idx0``
     - in
     - ``N0``
     - T0 row
   * - ``rq_tage_rd_idx``
     - in
     - 4 x ``NT``
     - Ti row in field ``i - 1``
   * - ``rq_tage_rd_tag``
     - in
     - 38
     - tags, T1 in 7:0, T2 in 16:8, T3 in 26:17, T4 in 37:27; registered with the read
   * - ``rq_tage_p1_taken``
     - out
     - 4
     - final direction per slot, in the cycle after a read
   * - ``rq_tage_p1_meta``
     - out
     - 4 x 8
     - per slot ``{final, pA, provider counter, P}`` (``RQ_FE_META_*``)
   * - ``rq_tage_tr_slot``
     - in
     - 4
     - slots trained
   * - ``rq_tage_tr_taken``
     - in
     - 4
     - their outcomes
   * - ``rq_tage_tr_meta``
     - in
     - 4 x 8
     - their metadata from prediction
   * - ``rq_tage_tr_idx``
     - in
     - 4 x ``NT``
     - the block's tagged rows (for the useful bits)
   * - ``rq_tage_tr_write``
     - out
     - 1
     - the block changes an array (combinational from the ``tr`` inputs and the useful bits)
   * - ``rq_tage_tr_apply``
     - in
     - 1
     - apply the block's training: useful bits, use-alternate, tick, LFSR
   * - ``rq_tage_tr_apply_write``
     - in
     - 1
     - with apply: write the changed rows, from the rows read in the previous cycle at the registered indices and tags; high in every training write cycle, also one that only the BTB needs
   * - ``rq_tage_walk_en``, ``rq_tage_walk_idx``
     - in
     - 1, ``N0``
     - write zeros to that row of T0 and, if below ``TAGE_ROWS``, of each Ti
   * - ``rq_tage_ev_write``, ``rq_tage_ev_alloc``, ``rq_tage_ev_alloc_fail``, ``rq_tage_ev_clear``
     - out
     - 1 each
     - in the apply cycle; ``rq_tage_ev_write`` when a row was written (a new row differs from the row read)

rq_fe_btb
~~~~~~~~~

Parameters ``BTB_SETS``, ``PC_W``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_btb_rd_en``, ``rq_btb_rd_idx``, ``rq_btb_rd_tag``, ``rq_btb_rd_start``
     - in
     - 1, ``NS``, 12, 2
     - read the set; tag and start slot registered with the read
   * - ``rq_btb_p1_hit``, ``rq_btb_p1_way``, ``rq_btb_p1_type``, ``rq_btb_p1_target``
     - out
     - 4, 4 x 2, 4 x 3, 4 x ``VPC_W``
     - per slot, from the start slot, in the cycle after a read; 0 for a slot without a hit and in a cycle after no read
   * - ``rq_btb_p1_cmp``
     - in
     - ``VPC_W``
     - the next PC P0 chose
   * - ``rq_btb_p1_target_eq``
     - out
     - 4
     - per slot, its target equals ``rq_btb_p1_cmp`` (compared per way, then selected)
   * - ``rq_btb_wr_en``
     - in
     - 1
     - training write cycle; the set was read in the previous cycle
   * - ``rq_btb_wr_kind``, ``rq_btb_wr_slot``, ``rq_btb_wr_way``, ``rq_btb_wr_type``, ``rq_btb_wr_target``
     - in
     - 2, 2, 2, 3, ``VPC_W``
     - insert, correct or invalidate (``RQ_FE_BTB_*``), the final end slot, the way that hit at prediction, the predecoded type, the final target
   * - ``rq_btb_wr_done``
     - out
     - 1
     - a way was written
   * - ``rq_btb_walk_en``, ``rq_btb_walk_idx``
     - in
     - 1, ``NS``
     - make that set invalid in every way

rq_fe_ubtb
~~~~~~~~~~

Parameters ``UBTB_ENTRIES``, ``PC_W``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_ubtb_p0_pc``
     - in
     - ``VPC_W``
     - start word PC of the block in P0
   * - ``rq_ubtb_p0_taken``, ``rq_ubtb_p0_target``
     - out
     - 1, ``VPC_W``
     - same-cycle hit with confidence 2 or more, and its target
   * - ``rq_ubtb_p1_valid``, ``rq_ubtb_p1_pc``, ``rq_ubtb_p1_taken``, ``rq_ubtb_p1_slot``, ``rq_ubtb_p1_target``
     - in
     - 1, ``VPC_W``, 1, 2, ``VPC_W``
     - training at the end of P1 (late inputs); the search for the start PC is made in P1 on the current entries

rq_fe_ras
~~~~~~~~~

Parameters ``RAS_ENTRIES``, ``FTQ_ENTRIES``, ``PC_W``. Holds the committed
stack, the top, and per FTQ id the checkpoint, the action, the push address
and the link. A reference is ``{1, id}`` for a push or ``{0, position}``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_ras_top_addr``
     - out
     - ``VPC_W``
     - address of the top, from registers
   * - ``rq_ras_p1_valid``, ``rq_ras_p1_id``, ``rq_ras_p1_op``, ``rq_ras_p1_addr``
     - in
     - 1, ``ID_W``, 2, ``VPC_W``
     - block written at the end of P1: checkpoint the top, apply the action (``RQ_FE_RAS_*``) with the push address
   * - ``rq_ras_fix_valid``, ``rq_ras_fix_id``, ``rq_ras_fix_op``, ``rq_ras_fix_addr``
     - in
     - 1, ``ID_W``, 2, ``VPC_W``
     - apply cycle: top from the block's checkpoint, then the action, which replaces the block's own; never with ``p1_valid``
   * - ``rq_ras_tr_valid``, ``rq_ras_tr_id``
     - in
     - 1, ``ID_W``
     - the block's action goes to the committed stack; references to its push become the committed position
   * - ``rq_ras_rd_id``, ``rq_ras_rd_addr``
     - in, out
     - ``ID_W``, ``VPC_W``
     - address of the block's checkpoint, for an unpredicted return in F2

rq_fe_ftq
~~~~~~~~~

Parameters ``FTQ_ENTRIES``, ``PC_W``. Pointers predict, fetch, prefetch,
commit and train, each ``ID_W + 1`` bits. Also produces the prefetch hints.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_ftq_p1_valid`` and ``rq_ftq_p1_start``, ``_oor``, ``_end``, ``_taken``, ``_target``, ``_hist_idx``, ``_hist_before``, ``_btb_hit``, ``_btb_way``, ``_btb_type``, ``_meta``
     - in
     - 1, ``VPC_W``, 1, 2, 1, ``VPC_W``, 64, 64, 4, 8, 12, 32
     - write the P1 block at the predict pointer; final fields start as the prediction, predecode types as none
   * - ``rq_ftq_wr_id``, ``rq_ftq_count``
     - out
     - ``ID_W``, ``ID_W + 1``
     - id the next block gets; live entries
   * - ``rq_ftq_fetch_valid``, ``rq_ftq_fetch_id``, ``rq_ftq_fetch_start``, ``rq_ftq_fetch_oor``
     - out
     - 1, ``ID_W``, ``VPC_W``, 1
     - the block at the fetch pointer, when it is not the predict pointer
   * - ``rq_ftq_fetch_adv``, ``rq_ftq_fetch_rewind``, ``rq_ftq_fetch_rewind_id``
     - in
     - 1, 1, ``ID_W``
     - step the fetch pointer, or set it back to a block
   * - ``rq_ftq_f2_id`` and ``rq_ftq_f2_start``, ``_oor``, ``_end``, ``_taken``, ``_target``, ``_btb_hit``, ``_btb_type``
     - in, out
     - ``ID_W``; ``VPC_W``, 1, 2, 1, ``VPC_W``, 4, 12
     - prediction of a block, for F2
   * - ``rq_ftq_pd_valid``, ``rq_ftq_pd_id``, ``rq_ftq_pd_type``
     - in
     - 1, ``ID_W``, 12
     - predecoded types, from F2
   * - fix bus, and ``rq_ftq_fix_start``, ``_hist_before``, ``_btb_hit``, ``_btb_type``, ``_pd_type``
     - in, out
     - ; ``VPC_W``, 64, 4, 12, 12
     - apply the fix; the fixed block's fields, combinational from ``rq_bpu_fix_id``
   * - ``rq_ftq_commit``
     - in
     - 3
     - the top's commit count
   * - ``rq_ftq_tr_valid``, ``rq_ftq_tr_id`` and ``rq_ftq_tr_start``, ``_oor``, ``_pred_end``, ``_pred_taken``, ``_pred_target``, ``_hist_idx``, ``_btb_hit``, ``_btb_way``, ``_btb_type``, ``_meta``, ``_pd_type``, ``_fin_end``, ``_fin_taken``, ``_fin_target``
     - out
     - 1, ``ID_W``, then as written
     - the block at the train pointer, when committed
   * - ``rq_ftq_tr_pop``
     - in
     - 1
     - training takes the block; free it
   * - ``rq_ftq_pf_valid``, ``rq_ftq_pf_line``
     - out
     - 1, ``PC_W - 6``
     - prefetch hint, registered

rq_fe_ifu
~~~~~~~~~

Parameters ``FTQ_ENTRIES``, ``IBUF_ENTRIES``, ``PC_W``. Inputs from P1:
``rq_ifu_p1_valid``, ``rq_ifu_p1_start``, ``rq_ifu_p1_oor`` and
``rq_ifu_p1_id`` (the block P1 writes this cycle, from registers). It drives
the cache request and takes the answer and refill ports of the top, uses the
FTQ's fetch, F2 and predecode ports and the return stack's read port, and
takes the fix bus and ``rq_ibuf_count``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_ifu_ib_count``
     - out
     - 3
     - instructions written to the queue this cycle, slots 0 up
   * - ``rq_ifu_ib_word``, ``_pc``, ``_id``, ``_end``, ``_taken``, ``_target``, ``_fault``
     - out
     - 4 x (32, ``VPC_W``, ``ID_W``, 1, 1, ``VPC_W``, 1)
     - the instructions
   * - ``rq_ifu_er_valid``, ``_id``, ``_slot``, ``_taken``, ``_target``, ``_oor``, ``_type``, ``_cause``
     - out
     - 1, ``ID_W``, 2, 1, ``VPC_W``, 1, 3, 5
     - early redirect, registered at the end of F3
   * - ``rq_ifu_ev_miss``, ``_nack``, ``_error``
     - out
     - 1 each
     - answers taken

rq_fe_ibuf
~~~~~~~~~~

Parameters ``IBUF_ENTRIES``, ``FTQ_ENTRIES``, ``PC_W``. Takes the IFU's
write port, ``rq_ibuf_clear`` (apply cycle of a backend redirect or flush:
empty the queue and present nothing in that cycle) and
``rq_ibuf_walk_active``, and drives the decode port of the top,
``rq_ibuf_count`` (entries held, from a register) and
``rq_fe_ev_ibuf_empty``.

rq_fe_bpu
~~~~~~~~~

Holds P0 and P1, ``G`` and ``Gp``, the registered backend redirect and flush,
the walk counter, and the training state. It drives the arrays' read, write
and walk ports, the micro-BTB, the return stack's P1, fix and training ports,
the FTQ's P1 write and ``rq_ftq_tr_pop``, the fix bus, and ``rq_ifu_p1_*``.
It makes the events override, redirect, flush, the three stalls, trained
blocks, array writes and early redirects by cause (applied ones only), and
``rq_fe_walk_active``.

The micro-BTB search feeds the next P0 PC only. The override compares the
final next PC with the P0 PC register through one-bit results: the BTB's
``rq_btb_p1_target_eq`` per slot, a compare of the return-stack top and one
of the next chunk, selected by the first taken slot.
