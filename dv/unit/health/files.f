rtl/dsd_pkg.sv
rtl/dsd_health.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_health_checker.sv
dv/unit/health/tb_health.sv
