rtl/dsd_pkg.sv
rtl/dsd_engine_pkg.sv
rtl/dsd_node_metric.sv
rtl/dsd_sibling_metric.sv
rtl/dsd_node_entry.sv
rtl/dsd_s1_engine.sv
rtl/dsd_s2_engine.sv
rtl/dsd_engine.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_engine_checker.sv
-f dv/model/model.f
dv/unit/engine/tb_engine_model.cpp
dv/unit/engine/tb_engine.sv
dv/formal/dsd_engine_props_sva.sv
