// ============================================================================
// shn_bind_maint.sv : binds the maintenance sequencer checker
// ============================================================================

bind shn_llc_maint shn_llc_maint_chk #(
    .LADDR_W       (LADDR_W),
    .WAY_W         (WAY_W),
    .MAINT_INFLIGHT(MAINT_INFLIGHT),
    .FLIGHT_W      (FLIGHT_W)
) u_maint_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .mt_start         (mt_start),
    .mt_done          (mt_done),
    .mt_err           (mt_err),
    .mn_req_valid     (mn_req_valid),
    .mn_req_ready     (mn_req_ready),
    .mn_req_inv       (mn_req_inv),
    .mn_req_setway    (mn_req_setway),
    .mn_req_laddr     (mn_req_laddr),
    .mn_req_way       (mn_req_way),
    .tk_mnt_done_valid(tk_mnt_done_valid),
    .busy_q           (busy_q),
    .flight_q         (flight_q),
    .lost_count       (lost_count_unused),
    .lost_rd_valid_q  (lost_rd_valid_q),
    .log_lost_valid   (log_lost_valid)
);
