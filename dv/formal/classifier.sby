[tasks]
ownership
progress

[options]
mode bmc
ownership: depth 14
progress: depth 28

[engines]
abc bmc3

[script]
ownership: read_slang dsd_pkg.sv dsd_ram_1r1w.sv dsd_fifo.sv dsd_classifier_walk.sv dsd_classifier.sv dsd_classifier_props.sv --top dsd_classifier_props -G PROGRESS=0
progress: read_slang dsd_pkg.sv dsd_ram_1r1w.sv dsd_fifo.sv dsd_classifier_walk.sv dsd_classifier.sv dsd_classifier_props.sv --top dsd_classifier_props -G OWNERSHIP=0
prep -top dsd_classifier_props

[files]
build/formal/pkg_cls4/dsd_pkg.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_fifo.sv
rtl/dsd_classifier_walk.sv
rtl/dsd_classifier.sv
dv/formal/dsd_classifier_props.sv
