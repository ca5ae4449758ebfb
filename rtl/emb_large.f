+incdir+rtl/include
+incdir+rtl/build/large
rtl/common/emb_ram_1p.v
rtl/common/emb_ram_1r1w.v
rtl/common/emb_ram_1r1w_mask.v
rtl/common/emb_ram_1p_tiles.v
rtl/common/emb_ram_1r1w_tiles.v
rtl/common/emb_ram_tile_read.v
rtl/common/emb_fifo.v
rtl/common/emb_rst_sync.v
rtl/common/emb_rr_arb.v
rtl/common/emb_crd_ret.v
rtl/common/emb_crd_issue.v
rtl/fp/emb_bf16_to_fp32.v
rtl/fp/emb_fp16_to_fp32.v
rtl/fp/emb_fp32_add.v
rtl/fp/emb_fp32_max.v
rtl/fp/emb_fp32_mul.v
rtl/fp/emb_fp32_to_bf16.v
rtl/fp/emb_fp32_to_fp16.v
rtl/fp/emb_recip_u32.v
rtl/fp/emb_fp32_rsqrt.v
rtl/fp/emb_fp32_rsqrt_seed.v
rtl/units/emb_cq.v
rtl/units/emb_cq_fetch.v
rtl/units/emb_cq_job.v
rtl/units/emb_bwd.v
rtl/units/emb_bwd_cam.v
rtl/units/emb_bwd_cam_bank.v
rtl/units/emb_bwd_comb.v
rtl/units/emb_bwd_drain.v
rtl/units/emb_bwd_grad.v
rtl/units/emb_bwd_store.v
rtl/units/emb_bwd_sumsq.v
rtl/units/emb_bxp.v
rtl/units/emb_bxp_fetch.v
rtl/units/emb_bxp_offs.v
rtl/units/emb_bxp_walk.v
rtl/units/emb_crd_arb.v
rtl/units/emb_csr.v
rtl/units/emb_csr_log.v
rtl/units/emb_ctl.v
rtl/units/emb_deq.v
rtl/units/emb_deq_qmul.v
rtl/units/emb_deq_scale.v
rtl/units/emb_idx.v
rtl/units/emb_idx_bag.v
rtl/units/emb_idx_fetch.v
rtl/units/emb_idx_offs.v
rtl/units/emb_idx_ret.v
rtl/units/emb_idx_row.v
rtl/units/emb_idx_sbuf.v
rtl/units/emb_opt.v
rtl/units/emb_opt_haz.v
rtl/units/emb_opt_addr.v
rtl/units/emb_opt_wb.v
rtl/units/emb_opt_rd.v
rtl/units/emb_opt_upd.v
rtl/units/emb_opt_step.v
rtl/units/emb_out.v
rtl/units/emb_fence.v
rtl/units/emb_inv.v
rtl/units/emb_out_wr.v
rtl/units/emb_rc.v
rtl/units/emb_rc_data.v
rtl/units/emb_rc_intake.v
rtl/units/emb_rc_mshr.v
rtl/units/emb_rd.v
rtl/units/emb_red.v
rtl/units/emb_red_fin.v
rtl/units/emb_rob.v
rtl/units/emb_rob_store.v
rtl/units/emb_rob_track.v
rtl/units/emb_slice.v
rtl/units/emb_tdt.v
rtl/units/emb_tdt_epoch.v
rtl/emb_top.v
