rtl/dsd_pkg.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_rob.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_rob_checker.sv
dv/unit/rob/tb_rob.sv
dv/formal/dsd_rob_props_sva.sv
