rtl/ym_pkg.sv
rtl/ym_crc32.sv
rtl/ym_reset_sync.sv
rtl/ym_ram_1p.sv
rtl/ym_ram_1r1w.sv
rtl/ym_clear_track.sv
rtl/ym_link_rx.sv
rtl/ym_align_link.sv
rtl/ym_event_align.sv
rtl/ym_unpack.sv
rtl/ym_bitonic_sorter.sv
rtl/ym_obj_store.sv
rtl/ym_pf_dist.sv
rtl/ym_pf_argmin.sv
rtl/ym_pf_link.sv
rtl/ym_pu_recip_rom.sv
rtl/ym_pu_accum.sv
rtl/ym_pu_index.sv
rtl/ym_pu_cand_buf.sv
rtl/ym_pu_weight.sv
rtl/ym_cordic_rot.sv
rtl/ym_cordic_xy.sv
rtl/ym_cordic_vec.sv
rtl/ym_sum_tree.sv
rtl/ym_met_mag.sv
rtl/ym_out_store.sv
rtl/ym_stream_egress.sv
rtl/ym_out_egress.sv
rtl/ym_out_pack.sv
rtl/ym_topn_sort.sv
rtl/ym_topn_pack.sv
rtl/ym_topn.sv
rtl/ym_ctrl_timer.sv
rtl/ym_ctrl_counters.sv
rtl/ym_ctrl_watchdog.sv
rtl/ym_ctrl_regs.sv
rtl/ym_ctrl.sv
rtl/ym_jet_add_tree.sv
rtl/ym_jet_capture.sv
rtl/ym_jet_seed.sv
rtl/ym_jet_cone.sv
rtl/ym_jet_ht.sv
rtl/ym_jet_iso.sv
rtl/ym_jet_calib.sv
rtl/ym_jet_cluster.sv
rtl/ym_top.sv
