rtl/dsd_pkg.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_fifo.sv
rtl/dsd_classifier_walk.sv
rtl/dsd_classifier.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_fifo_checker.sv
dv/sva/dsd_classifier_checker.sv
dv/unit/classifier/tb_classifier.sv
dv/formal/dsd_classifier_props_sva.sv
