Load-store unit microarchitecture
=================================

``rq_lsu`` is built from six units, two small shared blocks and a wiring top.
The load queue owns every per-load record and both ordering searches. The store queue owns the
store records and the arrays that the forwarding search reads. The two pipes
move one load and one store a cycle through their stages and talk to the
queues through the ports below. The drain unit writes committed stores to the
cache and keeps the fence queue. The slot block computes every allocation
slot's queue positions once for all three queues, and both pipes compute
their effective address in an instance of the same address block. The port behaviour is specified in
``doc/lsu_interface.rst``. This document is the contract between the units.

Stage names follow the load pipe. A is the cycle in which an op is at the
unit's load or store input, M is A+1, W is A+2 and WB is A+3. A pointer is an
index with one wrap bit above it. Every age decision is made from pointers.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Holds
     - Does
   * - ``rq_lsu_lq``
     - load queue entries, head (commit) and tail pointers, allocation-ready
       register, retry pick, violation report register
     - allocation and commit, mask kill and clear, per-entry state and wait
       reason, level readiness, slot reservation and retry pick, refill and
       invalidate compares, the store's search and the load's search, the
       report of the oldest violation found
   * - ``rq_lsu_sq``
     - store queue entries, drain, commit and tail pointers,
       allocation-ready register
     - allocation, address and data write from store A, commit, kill and
       clear of uncommitted entries, free on drain acceptance
   * - ``rq_lsu_fwd``
     - nothing
     - age mask in A, the load's store-queue search in M, the forwarded
       doubleword select in W
   * - ``rq_lsu_ld``
     - load pipe registers A to M, M to W and the writeback register
     - address add and checks (``rq_lsu_agu``), retry injection, cache request, outcome of the
       pass, cancel, wakeup, completion, data alignment and sign extension
   * - ``rq_lsu_st``
     - store pipe registers A to M, completion register
     - address add and checks (``rq_lsu_agu``), byte lanes, store-queue
       write, search request, completion
   * - ``rq_lsu_drain``
     - fence queue
     - in-order drain straight from the store-queue head, so a store can
       leave every cycle, fence clearing and completion, successor-read hold
   * - ``rq_lsu_slot``
     - nothing
     - each allocation slot's load-queue and store-queue pointer and its
       rank among the bundle's fences, from the registered tails
   * - ``rq_lsu_agu``
     - nothing
     - base plus immediate, alignment check by size, and the range check
       against ``PADDR_W``, for one pipe
   * - ``rq_lsu``
     -
     - wiring

Common rules
------------

Every unit takes ``rq_lsu_br_valid``, ``rq_lsu_br_mispredict``,
``rq_lsu_br_tag`` and ``rq_lsu_flush`` and applies them to its own state in
the same cycle. A pipe also registers them, so that the resolve, mispredict or
flush of cycle C also reaches the op at its input in C+1. A mispredict kills
the op, a resolve clears the bit in the op's mask, a flush kills every op.

Killed queue entries are always the youngest, so a tail moves back by the
number of killed entries. In a cycle in which a mispredict kills an entry,
every valid allocation slot also carries the bit and is killed. Flush drops
every uncommitted entry after the commits of the same cycle, and drops the
allocation of that cycle.

``rq_lsu_alloc_valid`` reaches the queues already ANDed with the allocation
ready, so a set bit is an allocation. ``rq_lsu_slot`` counts the older
slots of each kind by kind alone and gives every slot ``rq_slot_lq_ptr``
(``rq_lq_tail`` plus the older load slots) and ``rq_slot_sq_ptr``
(``rq_sq_tail`` plus the older store slots), and a fence slot
``rq_slot_fence_rank`` (the older fence slots). A load slot's entry and a
store's load boundary are its ``rq_slot_lq_ptr``, a store slot's entry and a
load's store boundary its ``rq_slot_sq_ptr``, and a fence's bounds are both.
The low bits of the pointers are the indices returned to the core, so they
hold whether or not the bundle is taken. Each queue decides itself which of
its slots take an entry, from the valid bit, the kind, the flush and the
branch kill, so the kill stays off the count. A dropped slot is always
younger than every taken one, so the positions of the taken slots hold.
Each queue keeps its own allocation-ready register, set when at least four
entries will be free in the next cycle. The top ANDs the three.

Only the load queue (for a load's store boundary) and the drain unit (for a
fence's store bound) take ``rq_slot_sq_ptr``. The store queue places its
stores on the entries that the pointers name, but it does not have the
pointers as inputs. The kinds arrive late, and with a compare per entry in
front of the write enables the path from the kinds missed the clock in
syntheses with 4 and 16 fences. Instead it counts each store slot's rank among
the bundle's stores from the kinds, as the slot block does, and picks the
mask, reorder-buffer id and load boundary of each rank. Entry ``e`` then takes
rank ``e - rq_sq_tail`` (modulo ``SQ_ENTRIES``) when that is below four, and
the distance comes from the registered tail. For example, with the tail at 30
and the bundle ``lw; sw; fence; sw``, the first store has rank 0 and goes to
entry 30, the second has rank 1 and goes to entry 31. The fence queue places
its entries the same way, by rank from its own tail.

Load queue ports
----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``rq_lq_tail``, ``rq_lq_head``
     - lq
     - registered tail and head pointers. The head is the oldest uncommitted
       load, so loads older than it have committed.
   * - ``rq_lq_alloc_ok``
     - lq
     - register, at least four free entries
   * - ``rq_lq_slot_free``
     - lq
     - low when the A slot two cycles later is reserved for a retry. Low in
       reset and in the first cycle after it.
   * - ``rq_lq_retry_valid``, ``rq_lq_retry_idx``
     - lq
     - in A, the op in A is a retry of that entry. The oldest load that is
       ready in the reserved cycle itself is picked. Never high in a cycle in
       which a new load may arrive.
   * - ``rq_lsu_ld_valid``, ``rq_lsu_ld_tag``, ``rq_lsu_ld_signed``
     - core
     - the load input in A. The queue writes the tag and sign into the entry
       of ``rq_lsu_ld_lq_idx`` on every first pass, so a retry can return
       them. The size comes back from the byte mask.
   * - ``rq_ld_a_idx``
     - ld
     - entry read in A, the retry index or the new load's index
   * - ``rq_lq_a_*``
     - lq
     - fields of entry ``rq_ld_a_idx``, combinational: reorder-buffer id,
       store boundary, and for a retry the stored address, size, sign,
       destination tag and mask
   * - ``rq_ld_m_valid``, ``rq_ld_m_idx``, ``rq_ld_m_addr``,
       ``rq_ld_m_bytes``
     - ld
     - a load pass without exception is in M with this physical address and
       byte mask in its doubleword. The queue runs the load's search with it
       and, at the end of M, writes the address, sets ``searched`` and
       records the forwarding source. A load that faulted in A does not
       raise ``rq_ld_m_valid``.
   * - ``rq_ld_m_fwd_valid``, ``rq_ld_m_fwd_ptr``
     - ld
     - the pass forwards in full from the store at that pointer
   * - ``rq_ld_w_valid``, ``rq_ld_w_idx``
     - ld
     - a pass of that entry is in W
   * - ``rq_ld_w_cancel``
     - ld
     - the pass does not complete. The entry is left out of both searches
       this cycle and ``searched`` and ``observed`` are cleared at the end of
       W.
   * - ``rq_ld_w_done``
     - ld
     - the pass completes, with or without an exception. The entry is done.
   * - ``rq_ld_w_reason``, ``rq_ld_w_wait_ptr``
     - ld
     - for a pass that is cancelled without exception, why it waits, and for
       the store reason the pointer of that store
   * - ``rq_st_m_valid``, ``rq_st_m_addr``, ``rq_st_m_bytes``,
       ``rq_st_m_ptr``, ``rq_st_m_lb``
     - st
     - a store is in M with this doubleword address and byte mask, its own
       store-queue pointer and its load boundary. The queue runs the store's
       search.
   * - ``rq_lq_viol_*``
     - lq
     - registered report of the oldest violation found in the previous cycle,
       with its kind
   * - ``rq_lq_evt_retry``, ``rq_lq_evt_fence_hold``
     - lq
     - a retry is in A; some load waits for a fence

Store queue ports
-----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``rq_sq_tail``, ``rq_sq_drain_ptr``
     - sq
     - registered tail and drain pointers. Entries from the drain pointer to
       the commit pointer are committed and not yet written.
   * - ``rq_sq_alloc_ok``
     - sq
     - register, at least four free entries
   * - ``rq_st_a_idx``
     - st
     - entry read in A
   * - ``rq_sq_a_rob_id``, ``rq_sq_a_lb``, ``rq_sq_a_wrap``
     - sq
     - that entry's reorder-buffer id, load boundary and the wrap bit of its
       pointer, combinational
   * - ``rq_st_a_wr_*``
     - st
     - write of the entry's doubleword address, byte mask and data in byte
       lanes at the end of A. It sets the entry's address-valid bit. A store
       that is killed or faulting does not write.
   * - ``rq_sq_head_*``
     - sq
     - the entry at the drain pointer, valid when it is committed
   * - ``rq_drn_accept``
     - drain
     - the cache accepted the head entry in this cycle. The entry is freed
       and its address-valid bit cleared at the end of the cycle.
   * - ``rq_sq_addr_valid``, ``rq_sq_addr``, ``rq_sq_bytes``,
       ``rq_sq_data``
     - sq
     - every entry's address-valid bit, doubleword address, byte mask and
       data, registered

Forwarding search ports
-----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``rq_fwd_a_age``
     - fwd
     - in A, one bit per store entry, set for the entries from the drain
       pointer up to the store boundary ``rq_lq_a_sb``
   * - ``rq_ld_m_age``, ``rq_ld_m_sb``
     - ld
     - the same mask and boundary, registered into M
   * - ``rq_fwd_m_hit``
     - fwd
     - an older store with a known address overlaps the load's bytes
   * - ``rq_fwd_m_full``
     - fwd
     - the youngest such store covers every byte of the load
   * - ``rq_fwd_m_hot``, ``rq_fwd_m_ptr``
     - fwd
     - that store, one-hot and as a pointer with its wrap bit
   * - ``rq_ld_w_fwd_hot``
     - ld
     - the one-hot registered into W
   * - ``rq_fwd_w_data``
     - fwd
     - that entry's doubleword of data

Drain and fence ports
---------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``rq_drn_alloc_ok``
     - drain
     - register, at least four free fence entries
   * - ``rq_drn_sr_pending``, ``rq_drn_sr_bound``
     - drain
     - a fence with the successor-read bit is pending, and the load-queue
       tail that the oldest such fence recorded. Loads at or after the bound
       are held. Registered.

Outcome of a load pass
----------------------

The load pipe decides in W, from registered state and the cache response,
in this order.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - exception found in A
     - done, with cause. First pass raises cancel.
   * - held by a fence with the successor-read bit (seen in M)
     - cancel, wait for the fence
   * - youngest older overlapping store covers the load
     - complete by forwarding
   * - youngest older overlapping store covers part
     - cancel, wait for that store
   * - no older overlap, cache hit
     - complete from the cache
   * - no older overlap, cache miss
     - cancel, wait for the line
   * - no older overlap, cache nack
     - cancel, ready at once

Cancel is raised only on the first pass. A completed retry raises the
wakeup with the load's tag. Every completed pass without exception loads the
writeback register, which is never dropped. Tag 0 gets no wakeup and no
writeback.
