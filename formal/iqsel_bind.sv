// Oldest-ready checker bound into the issue queue and select testbench
bind tb_iqsel rq_iqsel_age_chk #(
    .NUM_ENTRIES(N)
) u_age_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_flush(rq_flush),
    .rq_ren_kill_vec(rq_ren_kill_vec),
    .rq_ren_clear_vec(rq_ren_clear_vec),
    .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
    .rq_stq_wr_valid(rq_stq_wr_valid),
    .rq_stq_wr_entry(rq_stq_wr_entry),
    .rq_stq_wr_port(rq_stq_wr_port),
    .rq_stq_wr_src_rdy(rq_stq_wr_src_rdy),
    .rq_stq_wr_src_vec(rq_stq_wr_src_vec),
    .rq_stq_wr_mask(rq_stq_wr_mask),
    .rq_iq_free_vec(rq_iq_free_vec),
    .rq_iq_req(rq_iq_req),
    .rq_iq_block(rq_iq_block),
    .rq_sel_take(rq_sel_take),
    .rq_iss_ready(rq_iss_ready),
    .rq_sel_is_valid(rq_sel_is_valid),
    .rq_sel_is_entry(rq_sel_is_entry)
);
