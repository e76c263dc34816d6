rtl/dsd_pkg.sv
rtl/dsd_qr_pkg.sv
rtl/dsd_engine_pkg.sv
rtl/dsd_reset_sync.sv
rtl/dsd_fifo.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_ram_1rw.sv
rtl/dsd_regs.sv
rtl/dsd_job_decode.sv
rtl/dsd_job_fetch.sv
rtl/dsd_job_proc.sv
rtl/dsd_input_drain.sv
rtl/dsd_input_seq.sv
rtl/dsd_input_chan.sv
rtl/dsd_input_group.sv
rtl/dsd_input_rx.sv
rtl/dsd_input_apri.sv
rtl/dsd_input_unpack.sv
rtl/dsd_input_apri_path.sv
rtl/dsd_input_buf.sv
rtl/dsd_qr_dot2.sv
rtl/dsd_qr_gram_lane.sv
rtl/dsd_qr_gram_sum.sv
rtl/dsd_qr_gram.sv
rtl/dsd_qr_rsqrt.sv
rtl/dsd_qr_scale.sv
rtl/dsd_qr_solve.sv
rtl/dsd_qr_filter.sv
rtl/dsd_qr_update.sv
rtl/dsd_qr.sv
rtl/dsd_rotate.sv
rtl/dsd_dispatch_wait.sv
rtl/dsd_dispatch.sv
rtl/dsd_node_entry.sv
rtl/dsd_node_metric.sv
rtl/dsd_sibling_metric.sv
rtl/dsd_s1_engine.sv
rtl/dsd_s2_engine.sv
rtl/dsd_engine.sv
rtl/dsd_classifier_walk.sv
rtl/dsd_classifier.sv
rtl/dsd_llr.sv
rtl/dsd_rob.sv
rtl/dsd_packer.sv
rtl/dsd_health.sv
rtl/dsd_top.sv
