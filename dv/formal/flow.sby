[tasks]
flow
progress

[options]
flow: mode prove
flow: depth 3
progress: mode bmc
progress: depth 20

[engines]
flow: smtbmc yices
progress: abc bmc3

[script]
flow: read_slang dsd_pkg.sv dsd_ram_1r1w.sv dsd_fifo.sv dsd_rob.sv dsd_dispatch_wait.sv dsd_dispatch.sv dsd_flow_props.sv --top dsd_flow_props -G PROGRESS=0
progress: read_slang dsd_pkg.sv dsd_ram_1r1w.sv dsd_fifo.sv dsd_rob.sv dsd_dispatch_wait.sv dsd_dispatch.sv dsd_flow_props.sv --top dsd_flow_props -G FLOW=0 -G ORDER=0 -G HELPERS=0
prep -top dsd_flow_props

[files]
build/formal/pkg_rob4/dsd_pkg.sv
rtl/dsd_ram_1r1w.sv
rtl/dsd_fifo.sv
rtl/dsd_rob.sv
rtl/dsd_dispatch_wait.sv
rtl/dsd_dispatch.sv
dv/formal/dsd_flow_props.sv
