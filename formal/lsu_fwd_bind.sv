// Forwarding-search checker bound into the load-store unit
bind rq_lsu rq_lsu_fwd_chk #(
    .SQ_ENTRIES(SQ_ENTRIES),
    .PADDR_W(PADDR_W)
) u_fwd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ld_a_valid(rq_lsu_ld_valid || rq_lq_retry_valid),
    .rq_lq_a_sb(u_fwd.rq_lq_a_sb),
    .rq_sq_drain_ptr(u_fwd.rq_sq_drain_ptr),
    .rq_fwd_a_age(u_fwd.rq_fwd_a_age),
    .rq_ld_m_valid(rq_ld_m_valid),
    .rq_ld_m_age(u_fwd.rq_ld_m_age),
    .rq_ld_m_sb(u_fwd.rq_ld_m_sb),
    .rq_ld_m_addr(u_fwd.rq_ld_m_addr),
    .rq_ld_m_bytes(u_fwd.rq_ld_m_bytes),
    .rq_sq_addr_valid(u_fwd.rq_sq_addr_valid),
    .rq_sq_addr(u_fwd.rq_sq_addr),
    .rq_sq_bytes(u_fwd.rq_sq_bytes),
    .rq_fwd_m_hit(u_fwd.rq_fwd_m_hit),
    .rq_fwd_m_full(u_fwd.rq_fwd_m_full),
    .rq_fwd_m_hot(u_fwd.rq_fwd_m_hot),
    .rq_fwd_m_ptr(u_fwd.rq_fwd_m_ptr),
    .rq_ld_w_valid(rq_ld_w_valid),
    .rq_ld_w_fwd_hot(u_fwd.rq_ld_w_fwd_hot),
    .rq_sq_data(u_fwd.rq_sq_data),
    .rq_fwd_w_data(u_fwd.rq_fwd_w_data)
);
