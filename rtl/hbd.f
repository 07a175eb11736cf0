+incdir+rtl/include
rtl/hbd_axi_rd.v
rtl/hbd_class_sum.v
rtl/hbd_crc32.v
rtl/hbd_div.v
rtl/hbd_ensemble.v
rtl/hbd_features.v
rtl/hbd_features_adder.v
rtl/hbd_features_flux.v
rtl/hbd_features_shape.v
rtl/hbd_fifo.v
rtl/hbd_history.v
rtl/hbd_ingress.v
rtl/hbd_injector.v
rtl/hbd_lane_leaf.v
rtl/hbd_lane_level.v
rtl/hbd_loader.v
rtl/hbd_log2.v
rtl/hbd_log2_rom.v
rtl/hbd_lzc.v
rtl/hbd_model_store.v
rtl/hbd_moments.v
rtl/hbd_moments_acc.v
rtl/hbd_moments_beat.v
rtl/hbd_moments_mul.v
rtl/hbd_moments_seg.v
rtl/hbd_mul_wide.v
rtl/hbd_norm.v
rtl/hbd_ram_1r1w.v
rtl/hbd_ram_sp.v
rtl/hbd_recorder.v
rtl/hbd_regs.v
rtl/hbd_regs_apb.v
rtl/hbd_regs_check.v
rtl/hbd_regs_control.v
rtl/hbd_regs_counters.v
rtl/hbd_regs_frame.v
rtl/hbd_rst_sync.v
rtl/hbd_scorer.v
rtl/hbd_scrubber.v
rtl/hbd_secded_dec.v
rtl/hbd_secded_enc.v
rtl/hbd_tree_lane.v
rtl/hbd_trigger.v
rtl/hbd_top.v
