`verilator_config
// Package constants are shared by every unit, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/dsd_*pkg.sv"
// The block takes the a-priori packet's length from the descriptor, so TKEEP goes unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/dsd_input_apri.sv" -match "*s_axis_apri_tkeep*"
// Each intake reads only the parts of the sequence module's view that it needs
lint_off -rule PINCONNECTEMPTY -file "*rtl/dsd_input_*.sv" -match "*seq_intake_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dsd_input_apri.sv" -match "*seq_ctrl_nr_mismatch*"
