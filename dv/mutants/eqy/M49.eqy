# M49: saturating metric add that clamps at METRIC_MAX on >= instead of >
# Run from the repository root through prove.py, which writes the mutant copy.
# The change sits inside the function sat_add, so the job compares the function
# alone. Every caller passes the same arguments in both designs and gets the
# same result when the function is equal for every input.

[gold]
read_slang rtl/dsd_pkg.sv rtl/dsd_engine_pkg.sv dv/mutants/eqy/dsd_engine_pkg_view.sv --top dsd_sat_add_view
prep -top dsd_sat_add_view

[gate]
read_slang rtl/dsd_pkg.sv build/mutproof/M49/rtl/dsd_engine_pkg.sv dv/mutants/eqy/dsd_engine_pkg_view.sv --top dsd_sat_add_view
prep -top dsd_sat_add_view

[strategy simple]
use sat
depth 1
