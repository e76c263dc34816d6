rtl/dsd_pkg.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_fifo.sv
rtl/dsd_input_drain.sv
rtl/dsd_input_seq.sv
rtl/dsd_input_apri.sv
rtl/dsd_input_unpack.sv
rtl/dsd_input_apri_path.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_fifo_checker.sv
dv/sva/dsd_input_apri_checker.sv
dv/unit/input_apri/tb_input_apri.sv
