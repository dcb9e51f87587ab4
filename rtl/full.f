rtl/pkg/tsn_pkg.sv
rtl/core/tsn_egress_pkg.sv
rtl/core/tsn_gate_pkg.sv
rtl/core/tsn_frer_pkg.sv
+incdir+rtl/common
-y rtl/macros
rtl/common/tsn_cdc_fifo_status.sv
rtl/common/tsn_cdc_fifo.sv
rtl/common/tsn_clk_gate.sv
rtl/common/tsn_counter_inc.sv
rtl/common/tsn_counter_ram.sv
rtl/common/tsn_crc32.sv
rtl/common/tsn_crc32_256.sv
rtl/common/tsn_crc32_64.sv
rtl/common/tsn_pipe_reg.sv
rtl/common/tsn_pulse_sync.sv
rtl/common/tsn_ram_1r1w.sv
rtl/common/tsn_ram_sp.sv
rtl/common/tsn_rst_sync.sv
rtl/common/tsn_rst_handshake.sv
rtl/common/tsn_rst_status.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_sync.sv
rtl/port/tsn_gmii_rx.sv
rtl/port/tsn_gmii_tx.sv
rtl/port/tsn_mm_rx.sv
rtl/port/tsn_mm_rx_reset.sv
rtl/port/tsn_mm_verify.sv
rtl/port/tsn_mm_tx_pack.sv
rtl/port/tsn_mm_tx.sv
rtl/port/tsn_port_g.sv
rtl/port/tsn_port_xg.sv
rtl/port/tsn_rx_mac.sv
rtl/port/tsn_tx_mac.sv
rtl/port/tsn_tx_tags.sv
rtl/port/tsn_xgmii_rx.sv
rtl/port/tsn_xgmii_tx.sv
rtl/core/tsn_bufmgr.sv
rtl/core/tsn_bufmgr_adm.sv
rtl/core/tsn_bufmgr_cells.sv
rtl/core/tsn_bufmgr_drop.sv
rtl/core/tsn_bufmgr_scrub.sv
rtl/core/tsn_bufmgr_pool.sv
rtl/core/tsn_bufmgr_queue.sv
rtl/core/tsn_bufmgr_release.sv
rtl/core/tsn_csr.sv
rtl/core/tsn_csr_regs.sv
rtl/core/tsn_csr_tmr.sv
rtl/core/tsn_egress_edit_crc.sv
rtl/core/tsn_egress_edit_in.sv
rtl/core/tsn_egress_edit_mon.sv
rtl/core/tsn_egress_editor.sv
rtl/core/tsn_egress_frame_info.sv
rtl/core/tsn_egress_select.sv
rtl/core/tsn_egress_permit.sv
rtl/core/tsn_egress_shaper.sv
rtl/core/tsn_egress_sched_cfg.sv
rtl/core/tsn_egress_overrun.sv
rtl/core/tsn_egress_read_arb.sv
rtl/core/tsn_egress_counters.sv
rtl/core/tsn_egress_copies.sv
rtl/core/tsn_egress_contexts.sv
rtl/core/tsn_egress_macs.sv
rtl/core/tsn_egress_sent.sv
rtl/core/tsn_egress_sched.sv
rtl/core/tsn_frer_recover.sv
rtl/core/tsn_frer_pipe.sv
rtl/core/tsn_frer.sv
rtl/core/tsn_host_info.sv
rtl/core/tsn_host_rx.sv
rtl/core/tsn_host_ts.sv
rtl/core/tsn_host_tx.sv
rtl/core/tsn_fwd.sv
rtl/core/tsn_fwd_fault.sv
rtl/core/tsn_fwd_fdb.sv
rtl/core/tsn_fwd_scrub.sv
rtl/core/tsn_gate.sv
rtl/core/tsn_gate_add.sv
rtl/core/tsn_gate_core.sv
rtl/core/tsn_gate_left.sv
rtl/core/tsn_gate_list.sv
rtl/core/tsn_gate_scrub.sv
rtl/core/tsn_gate_walk.sv
rtl/core/tsn_gate_fault.sv
rtl/core/tsn_ingress_arb.sv
rtl/core/tsn_ingress_counters.sv
rtl/core/tsn_ingress_rr.sv
rtl/core/tsn_mm_regs.sv
rtl/core/tsn_parser.sv
rtl/core/tsn_port_fault.sv
rtl/core/tsn_psfp.sv
rtl/core/tsn_psfp_count.sv
rtl/core/tsn_psfp_blocked.sv
rtl/core/tsn_psfp_isolate.sv
rtl/core/tsn_psfp_meter.sv
rtl/core/tsn_safety.sv
rtl/core/tsn_safety_hold.sv
rtl/core/tsn_safety_marks.sv
rtl/core/tsn_safety_record.sv
rtl/core/tsn_safety_residence.sv
rtl/core/tsn_safety_wdg.sv
rtl/core/tsn_scrub.sv
rtl/core/tsn_stats.sv
rtl/core/tsn_stream_id.sv
rtl/core/tsn_stream_id_cam.sv
rtl/core/tsn_stream_id_hash.sv
rtl/core/tsn_time.sv
rtl/core/tsn_time_adjust.sv
rtl/core/tsn_time_cycle.sv
rtl/core/tsn_time_counter.sv
rtl/core/tsn_time_rx_capture.sv
rtl/core/tsn_time_tx_record.sv
rtl/top/tsn_switch_top.sv
