rtl/dsd_pkg.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_fifo.sv
rtl/dsd_packer.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_fifo_checker.sv
dv/sva/dsd_packer_checker.sv
dv/unit/packer/tb_packer.sv
dv/formal/dsd_packer_props_sva.sv
