+incdir+rtl/include
rtl/common/shn_rst_sync.v
rtl/common/shn_fifo.v
rtl/common/shn_fifo_ram.v
rtl/common/shn_rr_arb.v
rtl/common/shn_link_credit.v
rtl/common/shn_ram_1rw.v
rtl/common/shn_ram_1r1w.v
rtl/common/shn_ram_1r1w_lw.v
rtl/common/shn_secded_enc.v
rtl/common/shn_secded_dec.v
rtl/llc/shn_llc_netport.v
rtl/llc/shn_llc_ingress.v
rtl/llc/shn_llc_trk.v
rtl/llc/shn_llc_trk_ent.v
rtl/llc/shn_llc_trk_word.v
rtl/llc/shn_llc_trk_room.v
rtl/llc/shn_llc_trk_iss.v
rtl/llc/shn_llc_trk_hold.v
rtl/llc/shn_llc_trk_rsp.v
rtl/llc/shn_llc_trk_age.v
rtl/llc/shn_llc_trk_mnt.v
rtl/llc/shn_llc_tp.v
rtl/llc/shn_llc_tp_stage.v
rtl/llc/shn_llc_tp_tags.v
rtl/llc/shn_llc_tp_t2.v
rtl/llc/shn_llc_tp_t3.v
rtl/llc/shn_llc_tp_dec.v
rtl/llc/shn_llc_tp_dec_req.v
rtl/llc/shn_llc_tp_dec_upd.v
rtl/llc/shn_llc_shr.v
rtl/llc/shn_llc_owner.v
rtl/llc/shn_llc_lbuf.v
rtl/llc/shn_llc_resp.v
rtl/llc/shn_llc_data.v
rtl/llc/shn_llc_data_bank.v
rtl/llc/shn_llc_merge.v
rtl/llc/shn_llc_amo.v
rtl/llc/shn_llc_miss.v
rtl/llc/shn_llc_vbuf.v
rtl/llc/shn_llc_axi_rd.v
rtl/llc/shn_llc_axi_wr.v
rtl/llc/shn_llc_maint.v
rtl/llc/shn_llc_regs.v
rtl/llc/shn_llc_regs_log.v
rtl/llc/shn_llc_regs_maint.v
rtl/llc/shn_llc_slice.v
rtl/shn_llc.v
rtl/tu/shn_tu_link.v
rtl/tu/shn_tu_payload.v
rtl/tu/shn_gpu_tu_req.v
rtl/tu/shn_gpu_tu.v
rtl/tu/shn_mesi_tu_req.v
rtl/tu/shn_mesi_tu.v
rtl/tu/shn_mesi_tu_fwd.v
