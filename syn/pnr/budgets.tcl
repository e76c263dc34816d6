# Port budgets of the unit layouts, sourced by the unit and layout SDCs

# Every signal between two layouts has a launch figure D, the time from its
# launching flop to the driver's port, and a capture figure R, the time from
# the receiver's port to its capturing flop. With the wire allowance W they
# fill the window, D + W + R = period - setup margin. The driver's port gets
# an output delay of W + R and the receiver's an input delay of D + W. A
# signal that passes through a layout adds that layout's time to the D of
# the signal it leaves by and to the R of the one it enters by, so a chain of
# layouts still fits one window. The table holds D, R is what the window
# leaves, and a signal that is not listed gets half of the window less W on
# each side. W is an allowance only, because no layout holds the wires
# between the units.
set budget_wire 225
set budget_window [expr {$clk_period - $clk_setup_margin}]
set budget_default [expr {($budget_window - $budget_wire) / 2}]

# Earliest change at any port, after the edge. A driver's output -min check
# in OpenSTA requires arrival >= -(output delay) + hold uncertainty, so the
# output delay is the uncertainty less this figure. With 10 ps of uncertainty
# and 100 ps here the driver gets set_output_delay -min -90, must hold its
# output until 100 ps, and the receiver takes set_input_delay -min 100. The
# wire is taken to be 0 ps for hold.
set budget_early 100

# Ports of the block itself keep the outside world's 1,000 ps of dsd_top.sdc
set budget_outside 1000
set budget_outside_ports {s_axil_* m_axi_* s_axis_* m_axis_* irq}

# D in ps by signal, or by "module port" for the QR frames, whose ports have
# the generic names of the frame chain. The figures before layout that set
# them come from port_paths.tcl.
set budget_launch [dict create]
foreach {signal launch} {
  jp_flush                     400
  jp_cfg                       400
  flush                        400
  cycle                        400
  step_en                      400
  in_valid                     400
  out_valid                    400
  advance                      800
  regs_jp_enable               600
  regs_jp_ring_base            600
  regs_jp_abort                600
  regs_inbuf_timeout           600
  regs_health_clear            600
  llr_health_result            600
  llr_health_result_valid      600
  llr_health_saturations       600
  cls_disp_decision            600
  cls_disp_decision_valid      600
  rob_llr_ready                600
  rob_pack_release             900
} {
  # Short paths at the driver and long ones at the receiver. The job
  # configuration and flush reach every unit, and the QR frame counter every
  # frame. advance also passes the QR unit's own gates.
  dict set budget_launch $signal $launch
}
foreach {signal launch} {
  eng_disp_ready               1000
  eng_llr_valid                1000
  eng_cls_park_valid           1000
  disp_llr_erase_valid         1100
  inbuf_qr_valid               1100
  jp_inbuf_drop                1000
} {
  # jp_flush reaches these through the driver, and regs_jp_enable reaches
  # jp_inbuf_drop, which in turn reaches the stream readies of the block
  dict set budget_launch $signal $launch
}
foreach {signal launch} {
  inbuf_rot_apri               1800
  inbuf_health_apri_clamped    1800
  inbuf_health_apri_dropped    1800
  inbuf_health_stale           1800
  pack_rob_ready               1750
  {dsd_qr_gram out_state}      1900
  {dsd_qr_solve in_state}      1900
  {dsd_qr_update out_state}    1900
  {dsd_qr_update filter_recip} 1800
  {dsd_qr_filter recip}        1800
  {dsd_qr_update filter_base}  900
  {dsd_qr_filter base}         900
} {
  # Outputs from logic after the flops, into short paths at the receiver
  dict set budget_launch $signal $launch
}
foreach {signal launch} {
  inbuf_rot_valid              950
  inbuf_rot_apri_valid         1300
  rot_inbuf_apri_ready         1325
  rot_inbuf_ready              1675
} {
  # The rotation takes a sample and its a-priori record together, so each
  # of its two readies follows the other stream's valid within the cycle.
  # Both valids leave room for jp_flush through the input buffer.
  dict set budget_launch $signal $launch
}
foreach {signal launch} {
  disp_eng_valid               2050
  disp_cls_rerun_ready         1800
  health_regs_counters         1800
  jp_health_fetch_error        2000
} {
  # Paths through the driver from eng_disp_ready, cls_disp_decision,
  # regs_health_clear and m_axi_rvalid, whose D and W they include
  dict set budget_launch $signal $launch
}
foreach {signal launch} {
  units_jp_idle                2000
  upstream_idle                2000
  jp_health_job_valid          2000
  jp_health_job_code           2000
  jp_health_write_error        2000
  qr_health_ill_cond           2000
  qr_health_dropped_levels     2000
  disp_health_numeric          2000
  inbuf_health_sigma0          2000
  inbuf_health_saturated       2000
  rob_health_erased            2000
  {dsd_qr_scale in_valid}      1900
  {dsd_qr_scale in_state}      1900
} {
  # Gates in dsd_top or dsd_qr, in no layout: the idle products, the health
  # taps on handshakes and the QR unit's entry logic. Their inputs' D, W and
  # the gates fit in these figures.
  dict set budget_launch $signal $launch
}

# Budgets of every port but the clock and the reset, by bus. The flow names
# the design. Otherwise OpenSTA's current_design gives the name and the
# synthesis tool's an object.
if {[info exists ::env(DESIGN_NAME)]} {
  set budget_design $::env(DESIGN_NAME)
} else {
  set budget_design [current_design]
  catch {set budget_design [get_name $budget_design]}
}
set budget_ports [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend budget_ports [list in [regsub {\[\d+\]$} [get_full_name $port] {}]] $port
}
foreach port [all_outputs] {
  dict lappend budget_ports [list out [regsub {\[\d+\]$} [get_full_name $port] {}]] $port
}
dict for {key ports} $budget_ports {
  lassign $key direction name
  # The reset keeps the treatment that each SDC gives it
  if {$name eq "rst_n"} {
    continue
  }
  if {[dict exists $budget_launch "$budget_design $name"]} {
    set launch [dict get $budget_launch "$budget_design $name"]
  } elseif {[dict exists $budget_launch $name]} {
    set launch [dict get $budget_launch $name]
  } else {
    set launch $budget_default
    foreach pattern $budget_outside_ports {
      if {[string match $pattern $name]} {
        set launch [expr {$direction eq "in" ? $budget_outside : $budget_window - $budget_wire - $budget_outside}]
      }
    }
  }
  set capture [expr {$budget_window - $budget_wire - $launch}]
  if {$direction eq "in"} {
    set_input_delay -max [expr {$launch + $budget_wire}] -clock clk $ports
    set_input_delay -min $budget_early -clock clk $ports
  } else {
    set_output_delay -max [expr {$budget_wire + $capture}] -clock clk $ports
    set_output_delay -min [expr {$clk_hold_margin - $budget_early}] -clock clk $ports
  }
}
