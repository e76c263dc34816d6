rtl/dsd_pkg.sv
rtl/dsd_health.sv
dv/sva/dsd_health_checker.sv
dv/unit/health/tb_health.sv
