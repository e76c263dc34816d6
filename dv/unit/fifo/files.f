rtl/dsd_ram_1r1w.sv
rtl/dsd_fifo.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_fifo_checker.sv
dv/unit/fifo/fifo_harness.sv
dv/unit/fifo/tb_fifo.sv
dv/formal/dsd_fifo_props_sva.sv
