// Conservation checker bound into every free list
bind rq_fl rq_fl_cons_chk #(
    .NUM_PREGS(NUM_PREGS),
    .TAG_W(TAG_W),
    .NUM_CKPT(NUM_CKPT),
    .RESET_FREE_LAST(RESET_FREE_LAST)
) u_cons_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_flush(rq_flush),
    .rq_cmt_valid(rq_cmt_valid),
    .rq_cmt_rd(rq_cmt_rd),
    .rq_cmt_new_tag(rq_cmt_new_tag),
    .rq_cmt_old_tag(rq_cmt_old_tag),
    .rq_ren_alloc_valid(rq_ren_alloc_valid),
    .rq_ren_alloc_tag(rq_ren_alloc_tag),
    .rq_ren_alloc_mask(rq_ren_alloc_mask),
    .rq_ren_kill_vec(rq_ren_kill_vec),
    .rq_ren_clear_vec(rq_ren_clear_vec),
    .rq_ren_release_vec(rq_ren_release_vec),
    .rq_fl_head_tag(rq_fl_head_tag),
    .rq_fl_count(rq_fl_count),
    .rq_fl_pool_vec(rq_fl_pool_vec),
    .rq_fl_avec_q(rq_fl_avec_q),
    .held_q(),
    .cmt_q(),
    .avec_q()
);
