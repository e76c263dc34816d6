[tasks]
small
medium
full

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang dsd_pkg.sv dsd_ram_1r1w.sv dsd_rob.sv dsd_rob_props.sv --top dsd_rob_props
prep -top dsd_rob_props

[files]
small: build/formal/pkg_rob4/dsd_pkg.sv
medium: build/formal/pkg_rob16/dsd_pkg.sv
full: rtl/dsd_pkg.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_rob.sv
dv/formal/dsd_rob_props.sv
