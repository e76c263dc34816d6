rtl/dsd_pkg.sv
-f dv/model/model.f
rtl/dsd_llr.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_llr_checker.sv
dv/unit/llr/tb_llr.sv
