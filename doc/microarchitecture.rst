Randers-IQ microarchitecture
============================

This is the contract between the seven units inside ``rq_top``. The ports of
the block are in ``interface.rst``. The unit boundaries follow the pipeline:
``rq_ren`` owns the skid register, RN1 and RN2, ``rq_fl`` the free list and
tag buffer, ``rq_bsy`` the busy table, ``rq_stq`` the DS stage, ``rq_iq`` the
queue entries and their uncompared store, ``rq_sel`` the age matrix, issue
registers and the fixed-latency buses, and ``rq_rpl`` the four load shadow
slots. All inter-unit signals are named after the unit that drives them.

Readiness and shadow vectors
----------------------------

Every place that holds a readiness (a busy-table entry, the busy read in RN2,
a DS source, a queue source, an issue register, a delay line) holds a ready
bit and a 4-bit shadow vector. Bit ``s`` of the vector means the readiness
depends on the load in shadow slot ``s``. A source with ready set and an empty
vector is firmly ready and ignores the buses. Any other source is pending.

Every snoop point applies the same rule each cycle. If one of the eight
effective buses carries the source's tag, the source becomes ready with the
bus's vector, otherwise it keeps its own. If that next vector meets
``rq_rpl_cancel_vec`` the readiness is lost (ready and vector clear, or the op
is dropped for an issue register or delay line). Otherwise the bits of
``rq_rpl_confirm_vec`` are cleared from it. This covers readiness set in the
same cycle as the cancel or confirm. DS, the queue and select apply the
last-cycle pair of vectors described under Load shadow in place of these two.

Checkpoint control
------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``rq_ren_kill_vec``
     - one-hot ``t`` in a cycle that applies a mispredict of live checkpoint
       ``t``, else 0; low in a flush cycle
   * - ``rq_ren_clear_vec``
     - one-hot ``t`` in a cycle that applies a correct resolve of live ``t``
   * - ``rq_ren_release_vec``
     - every checkpoint released in this cycle: the resolved one, the
       mispredicted one and every live one whose branch holds ``t``, or all of
       them on flush

Every unit kills ops whose mask meets ``rq_ren_kill_vec`` and clears
``rq_ren_clear_vec`` from every mask it holds or writes in the cycle.

Tag allocation
--------------

``rq_fl_head_tag`` is the four oldest tags of the tag buffer and
``rq_fl_count`` the number of tags in it, both registers. ``rq_fl_primed`` is
high when the buffer plus the tags that stage 2 pushes at the end of this
cycle make at least four, ignoring this cycle's pops. It is used only to end
the rebuild after a flush or reset. The pick takes two cycles: a tag that is
free at the start of cycle c, and is among the four lowest, is in the buffer
from c+2 and can appear on ``rq_fl_head_tag`` from then. ``rq_fl_pool_vec`` is
an internal observation vector (free vector, pick register and tag buffer)
read only by checkers and testbenches. ``rq_ren_alloc_valid[i]`` is high for
an RN1 slot that has a destination and advances into RN2 in this cycle. RN1
can advance in a mispredict cycle although the kill takes its whole bundle,
because its ops are all younger than the live branch, and ``rq_fl`` puts the
tags allocated to killed ops straight back into the free vector. It takes
``rq_fl_head_tag`` number k, where k counts the allocating slots below it, and
``rq_fl`` pops as many tags. ``rq_ren_alloc_tag`` and ``rq_ren_alloc_mask``
give each allocating slot's tag and mask. ``rq_fl`` adds the tag to the
allocation vector of each checkpoint in the mask, except the one that
``rq_ren_clear_vec`` names in that cycle. ``rq_bsy`` marks the tag busy.

On a mispredict ``rq_fl`` returns the allocation vector of ``t`` to the free
vector and removes those tags from all sixteen allocation vectors, live or
not. A checkpoint whose branch is still in RN2 or DS is not yet live but may
already hold tags of younger ops in its vector. Every released checkpoint's
vector is cleared.

RN2 to DS
---------

``rq_ren_rn2_*`` is the RN2 register: per slot a valid, class, two source tags
after the in-bundle bypass (slot ``i`` uses entries ``2i`` and ``2i+1``), the
destination tag (0 for none), mask, checkpoint tag and payload. Valids are not
yet reduced by this cycle's kill. ``rq_bsy_rn2_rdy`` and ``rq_bsy_rn2_vec``
are the busy read of those eight tags with this cycle's buses, cancel and
confirm applied. Tag 0 reads ready with an empty vector. ``rq_stq_take`` is
high when DS takes the RN2 bundle at the end of the cycle, because DS is empty
or everything in it is placed in this cycle. It ignores the kill, so a killed
op that found no room holds DS for one more cycle. RN2 advances exactly when
it is high.

A branch in RN2 writes its checkpoint image and mask in every cycle it waits
there, from registers only, so the DS pick stays off their enables. The map
holds still while RN2 holds, and the checkpoint is not live yet, so the last
write is the one that counts. Only the live bit is written in the cycle the
branch leaves RN2, with this cycle's kill and flush applied.

Tag buses
---------

``rq_sel_wk_valid``, ``rq_sel_wk_tag`` and ``rq_sel_wk_vec`` are the eight
buses in their effective cycle. Buses 0 to 3 come straight from the issue
registers of ports 0 to 3 in the cycle the op is on its port, with the wake
tag chosen at grant, and are low when that tag is 0. Buses 4 and 5 come from
the multiply and load delay lines, and buses 6 and 7 are the external inputs
registered once. The vector is as carried, before this cycle's cancel and
confirm.

``rq_sel_ewk_valid`` and ``rq_sel_ewk_tag`` (index 0 to 3 for buses 4 to 7)
give the tag that will be effective in the next cycle. An early valid may stay
high in a cycle in which its delay line drops the op, so only the effective
valid of the next cycle decides. The queue compares these one cycle early and
keeps a registered match bit per source and bus. In the next cycle a match bit
wakes the source only while ``rq_sel_wk_valid`` of its bus is still high,
because a delay line can drop its broadcast on a cancel or mispredict. DS
makes the same early compare and hands its match bits to the queue with the
write (``rq_stq_wr_src_ematch``).

Queue write
-----------

``rq_stq_wr_valid[i]`` writes slot ``i`` into entry ``rq_stq_wr_entry[i]`` at
the end of the cycle. Slots are in age order and younger than every op already
in the queue. Source readiness and vectors are as they stand after this
cycle's snoop. Masks have this cycle's clear removed. The write enables ignore
this cycle's kill and flush, so a killed op is written too, and the queue
stores its entry as invalid. ``rq_iq_free_vec`` is the set of free entries at
the start of the cycle, and ``rq_iq_port_cnt`` the number of unissued entries
bound to each port, both from registers.

``rq_stq_wr_hot`` gives the same writes in one-hot form, with bit
``i*64+e`` set when slot ``i`` writes entry ``e``. The queue and the age
matrix take their write enables from it, because DS picks the entries as
one-hot vectors and an encode followed by a decode would add several gate
levels to the path from the free vector to the entry and age registers. The
entry numbers still go to the checkers.

In the split build the CAM field of a source holds its tag only while the
source is pending, and only as many low bits as its region compares. A firmly
ready source is written as 0, which no bus carries, and a match updates a
pending source only.

Wakeup-select loop
------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``rq_iq_req``
     - bit ``p*64+e``: entry ``e`` is valid, unissued, bound to port ``p``
       and both its sources are ready, by stored state, by a fast-bus match in
       this cycle, or by a registered late match whose bus is still valid
   * - ``rq_iq_wake_tag``
     - the tag entry ``e`` broadcasts on its port's fast bus (its destination
       for an alu or branch op with one, else 0)
   * - ``rq_iq_vec``
     - the union of the entry's source vectors after this cycle's matches,
       before cancel and confirm
   * - ``rq_iq_block``
     - entry must not load an issue register in this cycle (mask meets the
       kill, vector meets the cancel, or flush)
   * - ``rq_sel_take``
     - entry was granted and loaded an issue register at the end of the cycle

A grant loads port ``p``'s issue register when ``rq_iss_ready[p]`` is high and
the entry is not blocked. The entry is then marked issued. It is freed at the
end of the cycle if its vector, after the confirm, is empty, otherwise it is
held until the vector empties. A cancel that meets a held entry's source
re-arms the entry as unissued with its age unchanged.

Issue stage
-----------

``rq_sel_is_valid[p]`` and ``rq_sel_is_entry[p]`` name the entry whose op is
on port ``p`` in this cycle. The queue reads its uncompared store by that
index and drives ``rq_iq_is_*``. The mask read there already has every clear
up to the previous cycle applied, including one in the grant cycle. An entry
freed at the grant still holds its store contents here, because DS can write
it again at the end of this cycle at the earliest. ``rq_sel_is_vec[p]`` is the
op's vector, from which ``rq_rpl`` raises ``rq_iss_kill[p]`` in the next cycle
when it meets the cancel.

The multiply delay line takes a multiply with a destination from port 3 in T
and makes it effective on bus 4 in T+2. The load delay line takes a load with
a destination from port 4 in T with its vector plus the bit of ``rq_rpl_slot``
and makes it effective on bus 5 in T+2. Both hold the op's mask and vector and
drop the broadcast on kill, cancel or flush.

Load shadow
-----------

``rq_rpl_slot`` is a free-running two-bit cycle count. A load on port 4 in T
takes slot ``T mod 4`` and is live until the end of T+3. ``rq_rpl`` compares
the cancel input in T+3 with the load's destination tag. A matching cancel
drives ``rq_rpl_cancel_vec``. A live load that reaches the end of T+3 without
one drives ``rq_rpl_confirm_vec``. A slot is released early when its load is
killed by a mispredict, and then drives its bit of ``rq_rpl_confirm_vec`` in
that cycle, so the busy table does not keep the bit on the dead tags. A load
killed by a port kill in T takes no slot. Flush releases every slot.

``rq_rpl_cancel_vec`` and ``rq_rpl_confirm_vec`` go to the busy table. DS,
the queue and select take ``rq_rpl_last_cancel_vec`` and
``rq_rpl_last_confirm_vec`` instead. These give the verdict of the slot in its
last cycle with the mispredict left out, so a load killed in that cycle still
cancels or confirms there, and a slot released early gives no confirm. Every
op that holds the bit of a load killed in M is younger than the branch and is
killed in M as well, so only dead state sees the difference. We do this to
keep the branch-resolve inputs off the snoop paths of those three units, where
the kill would otherwise reach every queue write through the confirm.

Storage in flops
----------------

The uncompared store of the queue and the checkpoint images are flop arrays
with per-row write enables and read muxes, not memories behind a RAM
wrapper. Both need more ports in one cycle than a one- or two-port memory
gives, as the RTL shows.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Writes a cycle
     - Reads a cycle
   * - queue store in ``rq_iq``
     - 64 entries of 92 bits (payload 64, checkpoint tag 4, class 3 and three
       tags of 7)
     - 4, one per DS slot
     - 6, one per issue port in IS
   * - checkpoint images in ``rq_ren``
     - 16 images of 32 x 7 bits
     - 4, one per branch slot of the RN2 bundle
     - 1, a whole image of 224 bits for the restore

With memories of one or two ports the store would need a copy for every read
port and a bank for every write slot, and the muxes around them would cost
more than the flops. The restore reads all of one image at once and loads it
into the speculative map at the end of the mispredict cycle, so RN1 renames
from the restored map in the next cycle. A synchronous memory would deliver
the image a cycle later, which breaks the one-cycle restore, and a bundle of
four branches writes four images in one cycle.
