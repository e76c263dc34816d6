`verilator_config

// Line and branch points of the testbench only slow the build: the figures
// count rtl/ alone. Cover points and covergroups are kept.
coverage_off -file "dv/*"
