Fetch front end interface
=========================

The fetch front end ``rq_fe`` predicts the path of an RV64IM program one fetch
block at a time, fetches the blocks from the instruction cache and hands the
instructions to decode, up to four a cycle. This document gives everything
that can be seen at its ports: the port tables, the timing of each transfer,
the prediction algorithms down to the hash bits, and the outcome wherever
events meet. A reference model is written from it alone.

The block runs on one clock ``clk`` and has one active-low asynchronous reset
``rst_n``. The core has no compressed instructions, so every PC is a multiple
of four.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``PC_W``
     - 40
     - PC width in bits. A PC with a bit set at or above ``PC_W`` is out of range.
   * - ``FTQ_ENTRIES``
     - 32
     - fetch target queue entries, a power of two; ``ID_W`` is its log2
   * - ``UBTB_ENTRIES``
     - 16
     - micro-BTB entries
   * - ``IBUF_ENTRIES``
     - 16
     - instruction queue entries, at least 12
   * - ``RAS_ENTRIES``
     - 16
     - committed return-stack entries, a power of two
   * - ``T0_ROWS``
     - 1024
     - base table rows, a power of two
   * - ``TAGE_ROWS``
     - 256
     - rows of each tagged table, a power of two, at most ``T0_ROWS``
   * - ``BTB_SETS``
     - 256
     - BTB sets, a power of two, at most ``T0_ROWS``

Terms
-----

A *chunk* is an aligned 16-byte piece of code, four instructions, and its
*chunk address* is ``PC >> 4``. The instructions of a chunk are *slots* 0 to
3, so the slot of a PC is ``PC[3:2]``. A *line* is an aligned 64-byte piece
and its line address is ``PC >> 6``. A *word PC* is ``PC >> 2``. Targets are
held as word PCs of ``PC_W - 2`` bits.

A *fetch block* starts at any instruction of a chunk (its *start slot*) and
ends at the chunk's slot 3 or earlier at its first slot predicted taken (its
*end slot*). Each block gets an FTQ *id*. Ids are handed out in order modulo
``FTQ_ENTRIES``, starting at 0 after reset. A block is *live* from the cycle
after it is predicted until training frees its FTQ entry, and it is
*uncommitted* until the backend commits it.

Branch types are those of the RISC-V unprivileged specification's return
address stack hints (section "Unconditional Jumps"). A register is a *link
register* when it is ``x1`` or ``x5``.

.. list-table:: Branch types
   :header-rows: 1

   * - Code
     - Name
     - Instruction
     - Stack action
   * - 0
     - none
     - not a branch or jump
     - none
   * - 1
     - cond
     - BEQ, BNE, BLT, BGE, BLTU, BGEU
     - none
   * - 2
     - jump
     - JAL, ``rd`` not a link register
     - none
   * - 3
     - call
     - JAL, ``rd`` a link register
     - push
   * - 4
     - return
     - JALR, ``rd`` not a link register, ``rs1`` a link register
     - pop
   * - 5
     - indirect jump
     - JALR, neither ``rd`` nor ``rs1`` a link register
     - none
   * - 6
     - indirect call
     - JALR, ``rd`` a link register and ``rs1`` not, or ``rs1`` equal to ``rd``
     - push
   * - 7
     - return and call
     - JALR, ``rd`` and ``rs1`` link registers and different
     - pop, then push

An instruction word whose low seven bits are not one of the three opcodes
(1100011, 1101111, 1100111) is of type none. Predecode does not check
``funct3``.

Ports
-----

Every output is driven from registers through local logic only. No input
reaches an output in the same cycle.

.. list-table:: Clock, reset and status
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``rq_fe_reset_pc``
     - in
     - 64
     - PC fetched first after the reset walk. Read in the last cycle of the walk.
   * - ``rq_fe_walk_active``
     - out
     - 1
     - 1 during reset and the reset walk

.. list-table:: Decode port (slot ``k`` is field ``k`` of each vector)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_fe_dec_valid``
     - out
     - 4
     - instructions presented, contiguous from slot 0
   * - ``rq_fe_dec_ready``
     - in
     - 1
     - takes every valid instruction of the bundle
   * - ``rq_fe_dec_word``
     - out
     - 4 x 32
     - instruction word, 0 with a fault
   * - ``rq_fe_dec_pc``
     - out
     - 4 x ``PC_W``
     - PC
   * - ``rq_fe_dec_ftq_id``
     - out
     - 4 x ``ID_W``
     - id of the instruction's block
   * - ``rq_fe_dec_block_end``
     - out
     - 4
     - the instruction ends its block
   * - ``rq_fe_dec_pred_taken``
     - out
     - 4
     - predicted taken (only a block end can be)
   * - ``rq_fe_dec_pred_target``
     - out
     - 4 x ``PC_W``
     - predicted target when predicted taken, otherwise 0
   * - ``rq_fe_dec_fault``
     - out
     - 4
     - instruction access fault (cache error or out-of-range PC)

.. list-table:: Backend
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_fe_redirect_valid``
     - in
     - 1
     - a branch or jump was mispredicted
   * - ``rq_fe_redirect_ftq_id``
     - in
     - ``ID_W``
     - its block
   * - ``rq_fe_redirect_slot``
     - in
     - 2
     - its slot
   * - ``rq_fe_redirect_taken``
     - in
     - 1
     - resolved direction (1 for a jump)
   * - ``rq_fe_redirect_pc``
     - in
     - 64
     - correct next PC
   * - ``rq_fe_flush_valid``
     - in
     - 1
     - flush from commit
   * - ``rq_fe_flush_ftq_id``
     - in
     - ``ID_W``
     - block of the flushed instruction
   * - ``rq_fe_flush_slot``
     - in
     - 2
     - slot of the flushed instruction
   * - ``rq_fe_flush_pc``
     - in
     - 64
     - PC to fetch next
   * - ``rq_fe_commit_blocks``
     - in
     - 3
     - block-end instructions committed this cycle, 0 to 4

.. list-table:: Instruction cache
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_fe_ic_req_valid``
     - out
     - 1
     - fetch request; never refused
   * - ``rq_fe_ic_req_addr``
     - out
     - ``PC_W - 4``
     - chunk address
   * - ``rq_fe_ic_rsp_hit``
     - in
     - 1
     - answer in the cycle after a request: data valid
   * - ``rq_fe_ic_rsp_miss``
     - in
     - 1
     - answer: miss, a refill notification will follow
   * - ``rq_fe_ic_rsp_nack``
     - in
     - 1
     - answer: try again
   * - ``rq_fe_ic_rsp_error``
     - in
     - 1
     - answer: access error
   * - ``rq_fe_ic_rsp_data``
     - in
     - 128
     - the chunk, slot 0 in bits 31:0, with a hit
   * - ``rq_fe_ic_refill_valid``
     - in
     - 1
     - a line was refilled
   * - ``rq_fe_ic_refill_line``
     - in
     - ``PC_W - 6``
     - its line address
   * - ``rq_fe_ic_pf_valid``
     - out
     - 1
     - prefetch hint; has no answer and may be dropped
   * - ``rq_fe_ic_pf_line``
     - out
     - ``PC_W - 6``
     - line address of the hint

.. list-table:: Performance events, each 1 for one cycle per event, in the cycle after the event, except walk stalls, empty decode cycles and the three TAGE allocation events, which are 1 in their own cycle
   :header-rows: 1

   * - Port
     - Width
     - Counts
   * - ``rq_fe_ev_override``
     - 1
     - P1 replaced the next PC that P0 chose
   * - ``rq_fe_ev_early_redirect``
     - 5
     - early redirects by cause (bit numbers in the early redirect table)
   * - ``rq_fe_ev_redirect``
     - 1
     - backend redirects applied
   * - ``rq_fe_ev_flush``
     - 1
     - flushes applied
   * - ``rq_fe_ev_stall_ftq``
     - 1
     - P0 held a PC and did not read for want of FTQ room
   * - ``rq_fe_ev_stall_train``
     - 1
     - P0 held a PC and did not read because training held the arrays
   * - ``rq_fe_ev_stall_walk``
     - 1
     - a cycle of the reset walk
   * - ``rq_fe_ev_ic_miss``
     - 1
     - miss answers taken
   * - ``rq_fe_ev_ic_nack``
     - 1
     - nack answers taken
   * - ``rq_fe_ev_ic_error``
     - 1
     - error answers taken
   * - ``rq_fe_ev_ibuf_empty``
     - 1
     - a cycle with no valid instruction at the decode port, from the first cycle after the walk
   * - ``rq_fe_ev_train_block``
     - 1
     - a block was trained
   * - ``rq_fe_ev_array_write``
     - 1
     - a training write cycle, which holds the arrays whether or not a row changes
   * - ``rq_fe_ev_alloc``
     - 1
     - a training write cycle allocates a TAGE entry
   * - ``rq_fe_ev_alloc_fail``
     - 1
     - a training write cycle finds no entry to allocate
   * - ``rq_fe_ev_useful_clear``
     - 1
     - a training write cycle clears every useful bit

A miss, nack or error answer counts only when fetch takes it, not when it
belongs to a request whose answer is discarded. When P0 is held both for
FTQ room and by training, only ``rq_fe_ev_stall_train`` is 1. A block that
is read in cycle R, written in R+1 and allocates an entry gives
``rq_fe_ev_alloc`` in R+1 and ``rq_fe_ev_array_write`` and
``rq_fe_ev_train_block`` in R+2.

Reset and the walk
------------------

While ``rst_n`` is low every output is 0 except ``rq_fe_walk_active``, which
is 1. The first rising edge with ``rst_n`` high starts the reset walk. In walk
cycle ``r`` (``r`` from 0 to ``T0_ROWS - 1``) row ``r`` of T0 is written with
zeros, and, while ``r`` is below their row counts, row ``r`` of each tagged
table and set ``r`` of every BTB way. Useful bits, the use-alternate counter,
the tick, the LFSR, the micro-BTB, the return stack and every queue are reset
by ``rst_n`` itself. ``rq_fe_walk_active`` and ``rq_fe_ev_stall_walk`` are 1
in every walk cycle.

During reset and the walk the decode port, the cache request and the prefetch
port are idle, and the backend inputs must be idle: redirect and flush valid
low and a commit count of 0 (an assertion checks this). The cache sends no
answer, because there was no request. In the first cycle after the walk, P0
reads the block at ``rq_fe_reset_pc``. With cache hits and decode ready, its
first instruction is at the decode port in the fourth cycle after the walk
(the walk ending in cycle W, P0 in W+1, P1 and the request in W+2, the answer
in W+3, decode in W+4).

Prediction pipeline
-------------------

The predictor has two stages.

In **P0** the block's start PC is in a register. The indices and tags of every
array are computed from it and the global history, and the arrays are read. In
the same cycle the micro-BTB is searched with the start PC. If it holds the
PC with a confidence of 2 or more, P0 takes its target as the next block's
PC. Otherwise the next block's PC is the start of the next chunk (slot 0).

In **P1** the arrays' data is present. The BTB gives its hits by slot, TAGE
gives the direction of every slot, and the return stack gives its top. The
slots from the start slot to 3 are scanned in order. A slot with a BTB hit is
predicted taken when its type is cond and TAGE predicts taken, and always for
the other types. The first taken slot is the end slot and its target the
next PC: the return-stack top for the types return and return and call, the
BTB target otherwise. With no taken slot the block ends at slot 3 and the next
PC is the next chunk. If this next PC differs from the one P0 chose, P1
*overrides*: the block P0 is reading in this cycle is dropped, and P0 reads
the correct PC in the next cycle. This costs exactly one bubble. At the end of
P1 the block is written to the FTQ, the history and the return stack are
updated, and the micro-BTB is trained.

P0 reads only when the FTQ will have room for the blocks in P0 and P1, so
that a block never waits in P1. While it does not read, its PC stays, and
P1's override still replaces it.

Port sharing
~~~~~~~~~~~~

Each array has one port. In each cycle it serves exactly one of: the reset
walk, a training write, a training read, or the P0 read. The walk comes
first, then a training write, then the P0 read of the first block after a
redirect or flush, then a training read, then any other P0 read. Training
reads and writes take every array at once, so P0 does not read in those
cycles. Training starts no read in a cycle in which P0 reads the first block
after a redirect or flush. When P0 cannot read that block for want of FTQ
room, training goes ahead, so the FTQ drains.

Since a P0 read never shares a cycle with a training read or write, P1 works
on the rows as they were read in P0, and these hold every training write of
an earlier cycle. TAGE's final direction in P1 uses the use-alternate counter
as it is in the P1 cycle. It includes every training update applied in an
earlier cycle (the P0 cycle included) and none applied in the P1 cycle
itself. The return-stack top that P1 uses is taken the same way. For example,
a training write in the cycle before P0 is seen by that block's P1, both in
the rows and in the use-alternate counter, while a block that changes no array
and ends its training in the P1 cycle is seen only by later blocks.

Global history
~~~~~~~~~~~~~~

The history ``h`` is 64 bits, bit 0 the newest. A block adds one bit per
slot, from its start slot to its end slot, that hit in the BTB with type
cond, in slot order: 0 for a slot predicted not taken, 1 for a taken end
slot. Adding a bit ``b`` means ``h = {h[62:0], b}``. Two registers are kept:
``G``, the history after the last block that left P1, and ``Gp``, the history
before that block.

A block's arrays are indexed with the history before the previous block
(one block behind). The P0 read uses ``G`` when a block is in P1 in the same
cycle and ``Gp`` when P1 is empty. In the cycle a redirect or flush is
applied, P0 uses the history that the fix gives to ``Gp`` (below). The state
rule decides in every case, so the first block after a flush that drops a
block is indexed with the history before the dropped block.

Both registers are 0 after reset. Each FTQ entry keeps the history its block was indexed with (``index
history``) and ``G`` as it was before the block (``history before``).

Hashes
~~~~~~

Let ``c`` be the chunk address zero-extended to 48 bits and ``h`` the index
history. ``fold(h, L, W)`` is the ``W``-bit XOR of ``h[L-1:0]`` taken in
``W``-bit pieces: bit ``i`` of ``h`` (``i < L``) goes into bit ``i mod W``.

.. list-table::
   :header-rows: 1

   * - Value
     - Bits
     - Formula
   * - T0 row
     - ``n0 = log2(T0_ROWS)``
     - ``c[n0-1:0] ^ c[2*n0-1:n0]``
   * - Ti row, i = 1..4
     - ``n = log2(TAGE_ROWS)``
     - ``c[n-1:0] ^ c[2*n-1:n] ^ fold(h, Li, n)``
   * - Ti tag
     - ``Wi``
     - ``c[Wi+15:16] ^ fold(h, Li, Wi) ^ (fold(h, Li, Wi-1) << 1)``, cut to ``Wi`` bits
   * - BTB set
     - ``s = log2(BTB_SETS)``
     - ``c[s-1:0]``
   * - BTB tag
     - 12
     - ``c[s+11:s] ^ c[s+23:s+12]``

The history lengths ``Li`` are 5, 12, 27 and 64 and the tag widths ``Wi`` are
8, 9, 10 and 11 for T1 to T4.

TAGE
----

T0 has four 2-bit counters a row, slot ``k`` in bits ``2k+1:2k``; a counter
predicts taken at 2 or more. A row of Ti has four entries, slot ``k`` in bits
``k*(Wi+3) +: Wi+3``, each an entry ``{tag, ctr}`` with a 3-bit counter that
predicts taken at 4 or more. Every entry has a useful bit ``u``, in flops, 0
after reset. An entry the walk zeroed has tag 0 and counter 0, and it matches
a computed tag of 0 like any other entry.

Prediction of slot ``k``, with the rows read at the block's indices:

- The provider ``P`` is the highest ``i`` whose entry ``k`` has the block's
  tag ``i``, or none. The alternate is the next highest such table below
  ``P``, or T0, and with no provider it is T0.
- ``pP`` is the provider's prediction, ``pA`` the alternate's.
- The provider is *weak* when its counter is 3 or 4.
- The final direction is T0's with no provider, ``pA`` when the provider is
  weak and the 4-bit use-alternate counter is 8 or more, and ``pP``
  otherwise.

The use-alternate counter is 8 after reset. The FTQ entry keeps, per slot,
``P`` (0 for none), the provider's counter at prediction (T0's counter when
``P`` is 0), ``pA`` and the final direction.

Training a slot with outcome ``t``, in slot order within the block:

1. Counter. With a provider, if entry ``k`` of ``P``'s row still holds the
   block's tag ``P``, its counter moves one step toward ``t`` (saturating at
   0 and 7). Without a provider, T0's counter ``k`` moves one step toward
   ``t`` (0 to 3). The step uses the row as read at training.
2. Useful bit. With a provider and ``pP != pA``, ``u`` of entry ``(P, row, k)``
   becomes ``pP == t``.
3. Use-alternate. With a provider that was weak at prediction and
   ``pP != pA``, the counter moves one step toward ``pA == t`` (up if the
   alternate was right, saturating at 0 and 15).
4. Allocation. If the final direction was wrong and ``P`` is below 4, the
   candidates are the tables ``j > P`` whose entry ``k`` at the block's row
   has ``u == 0``. With none, the allocation fails: the tick counts up, and
   if it reaches 127 every useful bit is cleared and the tick becomes 0.
   Otherwise ``j1`` is the lowest candidate and ``j2`` the next one, if any.
   The LFSR's bit 0 picks ``j2`` when it is 1 and ``j2`` exists, ``j1``
   otherwise. The picked entry becomes ``{tag j, t ? 4 : 3}`` with ``u`` 0,
   the tick counts down (saturating at 0), and the LFSR steps once.

The LFSR is 16 bits, 16'hACE1 after reset, and steps as ``l = {l[14:0],
l[15] ^ l[13] ^ l[12] ^ l[10]}``. The tick is 7 bits, 0 after reset. A useful
bit clear happens after the block's other updates.

Only one slot of a block can have a wrong final direction (the block ends
there), so a block allocates at most once.

BTB
---

The BTB has ``BTB_SETS`` sets of four ways. A way holds ``{valid, tag, slot,
type, target}``, with a 12-bit tag, a 2-bit slot, a 3-bit type and a word
target of ``PC_W - 2`` bits, valid in the top bit. The walk makes every way
invalid.

A lookup reads the block's set. A way *hits* when it is valid and holds the
block's tag. For each slot ``k`` from the start slot to 3, the slot hits when
a hitting way holds slot ``k``; when several do, the lowest way counts. Each
set has a 2-bit round-robin pointer, 0 after reset.

Training the BTB, with ``e`` the block's final end slot (below):

- **Insert** when the block ends taken at ``e``, ``e`` did not hit at
  prediction and predecode found a branch or jump at ``e``. If a valid way
  of the set now holds the tag and slot ``e``, nothing is written. Otherwise
  the lowest invalid way is written, or, with none, the way the pointer names,
  and the pointer then steps by one. The way gets the tag, ``e``, the
  predecoded type and the final target.
- **Correct** when ``e`` hit at prediction as the predicted end, predicted
  taken, the block ends taken at ``e``, the BTB type at prediction is neither
  return nor return and call, and the final target differs from the predicted
  one. If the way is still valid with the tag and slot ``e``, its target and
  type are rewritten with the final target and the predecoded type.
- **Invalidate** when ``e`` hit at prediction as the predicted end, predicted
  taken, and predecode found no branch at ``e``. If the way is still valid
  with the tag and slot ``e``, it is written with zeros.

At most one of these applies to a block.

Micro-BTB
---------

The micro-BTB has ``UBTB_ENTRIES`` entries of ``{valid, start word PC, slot,
target, confidence}``, all invalid after reset, and a round-robin pointer, 0
after reset. It is searched in P0 with the block's start word PC, and a search sees the
entries as they were before any update in the same cycle. It is
trained at the end of P1 for every block that leaves P1 into the FTQ, except
out-of-range blocks, after searching it again for the start PC:

.. list-table::
   :header-rows: 1

   * - P1's final prediction
     - Entry found
     - Update
   * - taken at slot ``e`` to ``T``
     - yes, same slot and target
     - confidence up by one, saturating at 3
   * - taken at slot ``e`` to ``T``
     - yes, other slot or target
     - slot ``e``, target ``T``, confidence 2
   * - taken at slot ``e`` to ``T``
     - no
     - the entry at the pointer gets the block, ``e``, ``T`` and confidence 2; the pointer steps
   * - not taken
     - yes
     - confidence down by one, saturating at 0
   * - not taken
     - no
     - none

Return stack
------------

The committed stack has ``RAS_ENTRIES`` word addresses and a pointer ``cp`` to
its top, all 0 after reset. It is circular, so a push past the last entry
overwrites the oldest. A *reference* names either a committed position or the
speculative push of an FTQ entry. The stack *top* is a reference, the
committed position 0 after reset. The address of a reference is the committed
entry or the push's address.

Every block keeps a checkpoint, the top before it, and at most one push with
its address and a *link*, the reference below it. A *pop* moves the top to
the link of a push, or from committed position ``p`` to ``p - 1``. A *push*
records the address in the block's FTQ entry, with the current top as its
link, and makes the block's push the top.

In P1 the block's end slot, if predicted taken, decides the action by its
BTB type: push of the slot's PC + 4 for call and indirect call, pop for
return, pop then push for return and call. The predicted target of return
and return and call is the address of the top before the pop.

A redirect or flush of block ``B`` restores the top to ``B``'s checkpoint,
then applies the action of the redirected instruction's predecoded type
(none for a flush). The action replaces ``B``'s own from prediction.

When a block's training starts, its action is applied to the committed
stack: a pop steps ``cp`` down, a push steps ``cp`` up and writes the address
there, a pop then push writes the address at ``cp``. In the same cycle every
reference to the block's push (the top, checkpoints and links, including
those written in that cycle by P1 or a redirect) becomes that committed
position.

FTQ and the backend
-------------------

Every block predicted in P1 is written to the FTQ and keeps its entry until
training frees it (below). P0 reads only when the number of live entries
plus one for a block in P1 plus one is at most ``FTQ_ENTRIES``. An entry
still counts as live for this check in the cycle in which training frees
it.

Each entry has a *final* end slot, direction at the end and target. At
prediction they are the predicted end slot, whether it was predicted taken,
and the next PC. A redirect or flush changes them as below.

Decode side
~~~~~~~~~~~

The decode port presents the oldest instructions of the instruction queue,
up to four, in program order with valid slots contiguous from slot 0, and a
bundle may hold instructions of several blocks. With ``rq_fe_dec_ready`` high
every valid instruction is taken. The last instruction of each block has
``rq_fe_dec_block_end`` set. Only a block end can be predicted taken. The
predicted target of a taken block end is the next PC the front end follows
after it, including corrections made by predecode.

Redirect
~~~~~~~~

A redirect carries a block id, a slot, the resolved direction and the next
PC, for a branch or jump that was mispredicted. It must name a live,
uncommitted block and a slot from the block's start slot to its final end
slot whose instruction was taken at the decode port in an earlier cycle. The redirect is registered,
and in the next cycle (the *apply cycle*):

- The block's final end slot becomes the slot, its final direction the
  resolved one and its final target the next PC. Every younger block is
  dropped, so the next block gets id ``B + 1``.
- Every instruction in the instruction queue, the cache pipeline and the
  predictor is dropped, and nothing is written to the instruction queue in
  the apply cycle. The decode port presents nothing in the apply cycle.
  Instructions taken at the decode port in the cycle the redirect arrives
  are younger than it, and the backend drops them.
- ``Gp`` becomes the block's history before; ``G`` becomes that history plus
  a 0 for every slot from the start slot below the redirected slot that hit
  in the BTB with type cond, plus the resolved direction if predecode found a
  cond branch at the redirected slot.
- The return stack is restored as above.
- P0 reads the next PC in the apply cycle, so with a cache hit the first
  instruction of the new path is at the decode port four cycles after the
  redirect arrived (C+4). When a training write cycle falls in the apply
  cycle C+1 (``rq_fe_ev_array_write`` is 1 in C+2), P0 reads one cycle later
  (C+5). When the FTQ has no room after the redirect,
  P0 waits for training.
- From then on the redirected instruction ends its block.

The backend sends no redirect for an instruction that an earlier redirect or
flush dropped, but may send one for an instruction older than an earlier
redirect's later (out of order).

Flush
~~~~~

A flush carries a block id, a slot and the PC to fetch next. It comes from
commit, so every instruction older than the slot has committed. The
instructions of the block before the slot are committed with it. If the
slot is the block's start slot, the block is dropped, so the next block gets
id ``B``; otherwise its final end slot becomes the slot before, its final
direction not taken, and the next block gets ``B + 1``. Everything younger is
dropped as for a redirect. The history is set as for a redirect without a
bit for the flushed slot (a dropped block gives ``G = Gp =`` its history
before). The return stack's top becomes the block's checkpoint.

A flush and a redirect in the same cycle: the flush applies and the redirect
is dropped.

Commit
~~~~~~

``rq_fe_commit_blocks`` counts block ends committed in the cycle, in order.
A flush commits its block (when not dropped) in addition; a commit count in
the same cycle as a flush counts blocks older than the flushed one. The count
must not exceed the uncommitted blocks whose ends have been presented. A
block end is committed, and an instruction is flushed, no earlier than the
second cycle after the cycle in which it was taken at the decode port, so an
early redirect of a block (applied in the cycle after the block's
instructions can first be taken) always comes before its commit. A block
that is redirected is committed no earlier than the cycle after the
redirect arrived.

Training
~~~~~~~~

Committed blocks are trained in order. A block's first training cycle is
the cycle after its commit, or the last training cycle of the block before
it, whichever is later. A flush's own block, when it is not dropped, counts
as committed in the flush's apply cycle. For example, a block committed in
cycle C while the block before it is written in C+3 has its first training
cycle in C+3.

The first training cycle frees the block's entry and applies its stack
action. The block is decided in its second training cycle, from the
prediction-time data taken from its FTQ entry and the current useful bits. A block
*changes an array* when a slot's counter would move (the stored counter is
not already saturated toward the outcome), when an allocation has a
candidate, or when a BTB insert, correction or invalidation applies. A block
that changes no array takes no port cycle, and the rules above are applied
in its second training cycle, which ends its training, so such blocks are
trained one a cycle. A block that changes an array is read (all arrays, at
its indices) from its third training cycle on, in the first cycle that P0
does not take for its first read after a redirect or flush, and is written
in the cycle after the read, which ends its training. P0 does not read in
the read or the write cycle. In the write cycle every rule above is applied
to the rows as read, and an array is written only where its new row differs
from the row read (so a counter that has moved since prediction may step,
and a block may end up writing nothing). The slots trained in TAGE are those
from the start slot to the final end slot that hit in the BTB with type cond
at prediction; the outcome is the final direction at the final end slot and
not taken before it.

Fetch
-----

Fetch requests one chunk a cycle, in FTQ order. A request is taken straight
from P1 when every older block has been requested, otherwise from the FTQ.
A block is requested only when the instruction queue will have room for four
instructions when the answer arrives. No request is made in the apply cycle
of a redirect or flush.

The cache answers every request in the next cycle with exactly one of hit,
miss, nack and error. With a hit, the block's slots from its start slot to
its end slot are predecoded and written to the instruction queue at the end
of the cycle, subject to the early redirect rules below.

Requests come from registers, so when block A's miss, nack or error is
answered in cycle X the request of the next block B has gone out in X. B's
answer is discarded, and fetch rewinds to A.

- **Miss**: fetch waits for a refill notification of A's line, sent in X or
  later, and requests A again in the cycle after it sees it.
- **Nack**: fetch requests A again in X+1.
- **Error**: A's first instruction (its start slot) is delivered with the
  fault bit, word 0, as its block end, not predicted taken. Fetch requests
  nothing more until a redirect or flush.

A block whose PC is out of range (from the reset PC, a redirect, a flush or a
predecode target) is predicted as a one-instruction block at its start slot,
is not requested, and is delivered in the same way as an error, one cycle
after fetch reaches it (fetch reaches it only with queue room, as for a
request). P0 then stops until a redirect or flush. Its
decode PC is the low ``PC_W`` bits of the PC.

A next chunk or a PC + 4 past the top of the range is out of range too. A
return address (call PC + 4) wraps modulo ``2^PC_W``, and targets are held in
``PC_W - 2`` bits, so an out-of-range final target trains the BTB with its low
bits. Code should therefore not run into the last chunk of the PC range.

A redirect or flush drops a wait for a refill. A refill seen while fetch is
not waiting has no effect, and a wait accepts a refill of its line seen in
its miss cycle or later.

Early redirect
~~~~~~~~~~~~~~

Predecode checks the slots from the start slot to the predicted end slot
against the prediction. The first slot where one of these holds is
corrected:

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Where
     - New next PC
   * - 0
     - a jump or call (JAL) not predicted taken
     - any slot
     - PC + offset
   * - 1
     - a JAL predicted taken with another target
     - end slot
     - PC + offset
   * - 2
     - a cond branch predicted taken with another target
     - end slot
     - PC + offset
   * - 3
     - a return or return and call not predicted taken as one of those two
       types
     - any slot
     - address of the block's checkpoint top
   * - 4
     - a slot predicted taken holding no branch or jump
     - end slot
     - PC + 4, not taken

The instructions up to the corrected slot are written to the instruction
queue in the answer cycle X, with the corrected slot as block end and its
corrected prediction (taken with the new next PC, or not taken for cause 4).
Causes 0 and 3 cut the block there. An unpredicted cond branch and an
unpredicted indirect jump are left to the backend. An out-of-range PC +
offset leads to an out-of-range block.

The correction is checked in X+1 and registered, and is applied in X+2 like
a backend redirect of that slot with the corrected direction, except that
the instruction queue keeps its contents and the decode port goes on
presenting them. The answer of the request made in X is discarded and
nothing is written in X+1. The new path is at the decode port in X+5 with
cache hits.

Prefetch
--------

The prefetch port hints the line of each FTQ block that fetch has not yet
requested, in order, one block a cycle. A block whose line equals the last
line hinted is skipped (in its cycle). The hints follow the FTQ after a
redirect or flush, and the last line hinted is kept across them. A hint
in the apply cycle of a redirect or flush may name a block that the fix
drops. After a miss, nack or error of block A, A counts as requested, and
the blocks behind it whose answers were discarded count as not yet
requested. Out-of-range blocks are not hinted. Hints are never repeated for
a block.

When events meet
----------------

.. list-table::
   :header-rows: 1

   * - In one cycle
     - Outcome
   * - flush and redirect
     - the flush applies and the redirect is dropped
   * - backend redirect or flush applied, and an early redirect of a younger block due
     - the backend's applies and the early redirect is dropped
   * - redirect or flush applied while younger blocks are in P0, P1, the cache pipeline or the queue
     - they are dropped, and nothing is written to the queue in the apply cycle
   * - miss, nack or error of block A, request of block B
     - B's answer is discarded and fetch rewinds to A
   * - redirect or flush applied and a P1 override
     - the redirect applies and P1's block is dropped
   * - a training write due and the first P0 read after a redirect
     - the write goes first and P0 reads in the next cycle
   * - a training read due and the first P0 read after a redirect
     - P0 reads and training waits
   * - a training read or write and any other P0 read
     - training holds the arrays and P0 reads later
   * - refill notification of the line in the cycle its miss is answered
     - fetch requests again in the next cycle
   * - redirect or flush while fetch waits for a refill
     - the wait is dropped, and a refill of that line has no effect unless a new wait for it has begun
   * - commit of a block and a redirect of a younger one
     - both apply
   * - commit count and a flush
     - the count covers older blocks and the flush commits its own block
   * - training of a block's push and the P1 write of a checkpoint that refers to it
     - the checkpoint is written as the committed position
   * - early redirect due and a miss, nack or error answer of the next block
     - the early redirect applies and the answer is discarded
   * - instruction queue full
     - no request is made; no answer is ever dropped for lack of room

Interface rules
---------------

These are checked by assertions in the testbench and the RTL's checkers.

- During reset and the walk, redirect and flush valid are low and the commit
  count is 0.
- A redirect or flush names a live, uncommitted block.
- The commit count does not exceed the uncommitted blocks, and a block end
  or a flushed instruction taken at the decode port in cycle D is committed
  or flushed in D+2 or later. A block redirected in cycle C is committed in
  C+1 or later.
- The cache answers each request with exactly one of hit, miss, nack and
  error in the next cycle, and never answers without a request.
