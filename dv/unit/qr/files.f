rtl/dsd_pkg.sv
-f dv/model/model.f
rtl/dsd_qr_pkg.sv
rtl/dsd_qr_rsqrt.sv
rtl/dsd_qr_dot2.sv
rtl/dsd_qr_scale.sv
rtl/dsd_qr_gram_lane.sv
rtl/dsd_qr_gram_sum.sv
rtl/dsd_qr_gram.sv
rtl/dsd_qr_solve.sv
rtl/dsd_qr_filter.sv
rtl/dsd_qr_update.sv
rtl/dsd_qr.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_qr_checker.sv
dv/unit/qr/tb_qr.sv
