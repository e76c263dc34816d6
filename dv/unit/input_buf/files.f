rtl/dsd_pkg.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_fifo.sv
rtl/dsd_input_drain.sv
rtl/dsd_input_seq.sv
rtl/dsd_input_chan.sv
rtl/dsd_input_group.sv
rtl/dsd_input_rx.sv
rtl/dsd_input_apri.sv
rtl/dsd_input_unpack.sv
rtl/dsd_input_apri_path.sv
rtl/dsd_input_buf.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_fifo_checker.sv
dv/sva/dsd_input_buf_checker.sv
dv/sva/dsd_input_apri_checker.sv
dv/unit/input_buf/tb_input_buf.sv
