// ============================================================================
// shn_bind_tu.sv : checker binding for the translation units
// ============================================================================

bind shn_mesi_tu shn_mesi_tu_chk #(
    .LADDR_W        (TU_LADDR_W),
    .LINES_IN_FLIGHT(LINES_IN_FLIGHT),
    .WB_DEPTH       (WB_DEPTH)
) u_mesi_tu_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .l1_req_valid  (l1_req_valid),
    .l1_req_ready  (l1_req_ready),
    .l1_req_op     (l1_req_op),
    .l1_req_laddr  (l1_req_laddr),
    .l1_snp_valid  (l1_snp_valid),
    .l1_snp_ready  (l1_snp_ready),
    .l1_snp_op     (l1_snp_op),
    .l1_snp_laddr  (l1_snp_laddr),
    .l1_sna_valid  (l1_sna_valid),
    .mtu_up        (mtu_up),
    .send_gen      (send_gen),
    .send_wb       (send_wb),
    .send_rsp      (send_rsp),
    .send_dat      (send_dat),
    .slot_valid_q  (slot_valid_q),
    .slot_laddr_ext(slot_laddr_flat),
    .wb_valid_q    (wb_valid_q),
    .wb_laddr_ext  (wb_laddr_flat),
    .send_gen_laddr(slot_laddr_q[genq_head]),
    .fe_state_q    (u_fwd.fe_state_q),
    .fwd_op        (u_fwd.fwd_op),
    .class_hold    (u_fwd.class_hold),
    .class_go      (u_fwd.class_go),
    .fwd_bad       (u_fwd.fwd_bad),
    .fwd_partial   (u_fwd.fwd_partial),
    .ans_op_q      (u_fwd.ans_op_q),
    .mtu_proto_err (mtu_proto_err),
    .fe_dat_valid  (fe_dat_valid),
    .fe_dat_ready  (fe_dat_ready),
    .send_pl       (send_pl),
    .pullq_empty   (u_pay.pullq_empty)
);

bind shn_gpu_tu shn_gpu_tu_chk #(
    .LADDR_W      (TU_LADDR_W),
    .WORDS        (TU_WORDS),
    .MISS_ENTRIES (MISS_ENTRIES),
    .WRITE_ENTRIES(WRITE_ENTRIES)
) u_gpu_tu_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .l1_acc_valid  (l1_acc_valid),
    .l1_acc_ready  (l1_acc_ready),
    .l1_acc_op     (l1_acc_op),
    .l1_acc_laddr  (l1_acc_laddr),
    .l1_acc_wmask  (l1_acc_wmask),
    .l1_inv_valid  (l1_inv_valid),
    .l1_inv_ready  (l1_inv_ready),
    .l1_rsp_install(l1_rsp_install),
    .gtu_proto_err (gtu_proto_err),
    .gtu_up        (gtu_up),
    .send_gen      (send_gen),
    .send_rsp      (send_rsp),
    .send_dat      (send_dat),
    .ms_valid_q    (ms_valid_q),
    .ms_marked_q   (ms_marked_q),
    .wr_valid_q    (wr_valid_q),
    .wr_atomic_q   (wr_atomic_q),
    .fn_state_q    (fn_state_q),
    .fn_acq_q      (fn_acq_q),
    .acc_take      (acc_take),
    .merge_hit     (merge_hit),
    .merge_idx     (merge_idx),
    .drain_go      (drain_go),
    .drain_marked  (ms_marked_q[drain_miss]),
    .fn_rsp_go     (fn_rsp_go)
);
