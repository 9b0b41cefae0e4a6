Load-store unit cover points
============================

The test plan's cover points sit in ``rq_lsu_cover_points``, which the
testbench instantiates next to the reference model. The module reads the
unit's ports and the reference model's state and never looks inside the
design, so it also runs on a netlist. The stage of an op follows from its A
cycle: a load or store is in A in the cycle in which the testbench drives it,
a retry is in A in the cycle of ``rq_lsu_evt_retry``, and M, W and WB are the
next three cycles. The reference model keeps these positions, and the cover
module works out one helper bit per point at the falling edge of each cycle.
Each point is then a ``cover property`` on its helper bit, named as in the
table below, and a plain counter. Every test prints one ``COVER <name>
<count>`` line per point when it ends.

There is one point for each row of the table of events that meet in the
interface specification (section When events meet), and further points for
kills, flushes and invalidates in each stage. A point about an op in A is
taken one cycle late, when the reference model has placed that op in M and
knows its address and age. The tests named ``meet_*`` were written for
points that only the random-traffic runs hit, and each of them fails when its
own point is not hit during the run.

Two rows cannot happen, a retry together with a new load in A and a report
together with the commit of the reported load. Their points cover the
nearest legal case instead. Some points see one pattern from two sides and
always count the same: a store and a younger load both in A are both in M in
the next cycle, and a fence that clears while a load it held is in M
completes while that load is in W.

=============================  ===========================================================================  ====================
Cover point                    Event in one cycle                                                           Test
=============================  ===========================================================================  ====================
cover_st_a_ld_m                store in A writes its address, a younger load in M searches                  unknown_store
cover_st_ld_both_a             store and a younger load both in A                                           fence
cover_st_m_ld_m                store in M searches, a younger load in M                                     fence
cover_st_m_ld_w_cancel         store in M searches, a younger overlapping load in W is cancelling           unknown_store
cover_inv_ld_m                 load in M, invalidate of its line                                            mc_refill_inv
cover_inv_ld_w_cancel          load in W cancelling, invalidate of its line                                 corr
cover_inv_ld_a                 load in A, invalidate of its line                                            mc_inv_late
cover_refill_ld_w_miss         load in W answered miss, refill of its line                                  miss_refill
cover_two_miss_one_refill      refill of a line, one load answered miss in W and another already waiting    retry_busy
cover_refill_many_wait         refill of a line for which two or more loads wait                            retry_busy
cover_refill_inv               refill and invalidate of one line for which a load waits                     mc_refill_inv
cover_take_ld_m                cache takes a store, a load in M overlaps it                                 fwd_committed
cover_take_ld_a                cache takes a store, an overlapping load in A                                mc_accept_late
cover_take_inv                 cache takes a store, invalidate of the same line                             mc_accept_late
cover_take_fwd_remote          load in M forwards from a store the cache takes, a remote write follows      mc_drain_remote
cover_wait_store_take          cache takes the store that a load will wait for, the load in M or W          lr3_fence_race
cover_fence_done_ld_w          fence with successor read completes, a load it held in W                     lr3_fence_race
cover_fence_done_ld_am         fence with successor read completes, a younger load in A or M                lr3_fence_race
cover_two_fences_clear         head fence clears and the next one could clear too                           lr2_fence_bundle
cover_fence_last_older         fence clears as its last older load commits or last older store is taken     fence
cover_retry_new_load           retry in A with ``rq_lsu_ld_kill`` high and no load valid                    retry_busy
cover_two_searches             store search and load search both find a load                                corr
cover_st_cmp_viol              store completion and a violation report                                      unknown_store
cover_viol_commit              violation report while an older load commits                                 meet_viol_commit
cover_commit_misp              commit and a mispredict                                                      meet_commit_misp
cover_commit_flush             commit and a flush                                                           corr
cover_alloc_free               allocation and a load commit, store write or fence completion                retry_busy
cover_alloc_misp               allocation and a mispredict of a bit its slots carry                         mispredict
cover_alloc_resolve            allocation and a correct resolve of a bit its slots carry                    meet_alloc_resolve
cover_alloc_flush              allocation and a flush                                                       flush
cover_misp_op_a                mispredict of t and an op in A with t, or one arriving in the next cycle     mispredict
cover_resolve_op_a             op arrives in A with bit t the cycle after a correct resolve of t            meet_resolve_op_a
cover_kill_ld_w_done           mispredict or flush of a load whose pass completes in W                      mispredict
cover_flush_wb_commit          flush with a load in WB that commits in the flush cycle                      lr1_wb_flush
cover_flush_port_op            load or store arrives in A the cycle after a flush                           lr4_flush_port
cover_take_flush               cache takes a store and a flush                                              flush
cover_fence_kill_done          mispredict or flush of a fence whose completion is due                       meet_fence_kill_done
cover_answer_killed            cache answers a request whose pass was killed                                mispredict
cover_st_a_ld_m_dw             store in A writes its address, a younger load in M on the same doubleword    unknown_store
cover_st_m_ld_m_ovl            store in M searches, a load in M overlaps its bytes                          forward
cover_inv_ld_w                 load in W, invalidate of its line                                            corr
cover_inv_ld_queue             invalidate of the line of a completed load waiting in the queue              corr
cover_fence_done_alloc         fence completion and an allocation                                           lr2_fence_bundle
cover_misp_ld_a                mispredict kills a load in A                                                 mispredict
cover_misp_ld_m                mispredict kills a load in M                                                 mispredict
cover_misp_ld_w                mispredict kills a load in W                                                 mispredict
cover_misp_ld_wb               mispredict kills a load in WB                                                mispredict
cover_misp_st_a                mispredict kills a store in A                                                mispredict
cover_misp_st_m                mispredict kills a store in M                                                mispredict
cover_flush_ld_a               flush of a load in A                                                         flush
cover_flush_ld_m               flush of a load in M                                                         flush
cover_flush_ld_w               flush of a load in W                                                         flush
cover_flush_ld_wb              flush of an uncommitted load in WB                                           flush
cover_flush_st_a               flush of a store in A                                                        flush
cover_flush_st_m               flush of a store in M                                                        flush
cover_retry_held_load          retry in a reserved slot while the core holds a ready load back              retry_busy
cover_two_violations           store search and load search find two different loads                        corr
cover_fence_clear_held_m       fence with successor read clears while a load it held is in M                lr3_fence_race
cover_fence_clear_held_w       fence with successor read clears while a load it held is in W                lr3_fence_race
=============================  ===========================================================================  ====================
