rtl/tnb_pkg.sv
rtl/tnb_fifo_ptr.sv
rtl/tnb_fifo.sv
rtl/tnb_ram_1p.sv
rtl/tnb_ram_1r1w.sv
rtl/tnb_rx_decode.sv
rtl/tnb_rx_grant.sv
rtl/tnb_rx_beats.sv
rtl/tnb_rx_route.sv
rtl/tnb_rx_payload.sv
rtl/tnb_rx_output.sv
rtl/tnb_rx.sv
rtl/tnb_xlat.sv
rtl/tnb_ord_queue.sv
rtl/tnb_ord.sv
rtl/tnb_npt_pkg.sv
rtl/tnb_npt_wheel.sv
rtl/tnb_npt_reads.sv
rtl/tnb_npt_tags.sv
rtl/tnb_npt_buf.sv
rtl/tnb_npt_emit_data.sv
rtl/tnb_npt_emit_heads.sv
rtl/tnb_npt_emit_cpl.sv
rtl/tnb_npt_emit_take.sv
rtl/tnb_npt_emit.sv
rtl/tnb_npt.sv
rtl/tnb_cont.sv
rtl/tnb_cfg_space.sv
rtl/tnb_cfg_regs.sv
rtl/tnb_cfg_cplq.sv
rtl/tnb_cfg.sv
rtl/tnb_msg.sv
rtl/tnb_egr_credit.sv
rtl/tnb_egr_stage.sv
rtl/tnb_egr_post.sv
rtl/tnb_egr_np.sv
rtl/tnb_egr_queue.sv
rtl/tnb_egr_stall.sv
rtl/tnb_egr_tx.sv
rtl/tnb_egr.sv
rtl/tnb_top.sv
