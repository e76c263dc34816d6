# M50: order term squared with its first operand cast to 46 bits instead of 38
# Run from the repository root through prove.py, which writes the mutant copy.
# The change sits inside the function order_term, so the job compares the
# function alone. Every caller passes the same arguments in both designs and
# gets the same result when the function is equal for every input.

# SAT gave no answer on the two 19 by 19 bit squares within ten minutes, so the
# products are cut out of both designs as for M28 (cut_map.v, cut_boxes.v).
[gold]
read_slang rtl/dsd_pkg.sv rtl/dsd_engine_pkg.sv dv/mutants/eqy/dsd_engine_pkg_view.sv --top dsd_order_term_view
prep -top dsd_order_term_view
rename -enumerate -pattern cut_% t:$mul
read_verilog -lib dv/mutants/eqy/cut_boxes.v
techmap -map dv/mutants/eqy/cut_map.v t:$mul
hierarchy -top dsd_order_term_view

[gate]
read_slang rtl/dsd_pkg.sv build/mutproof/M50/rtl/dsd_engine_pkg.sv dv/mutants/eqy/dsd_engine_pkg_view.sv --top dsd_order_term_view
prep -top dsd_order_term_view
rename -enumerate -pattern cut_% t:$mul
read_verilog -lib dv/mutants/eqy/cut_boxes.v
techmap -map dv/mutants/eqy/cut_map.v t:$mul
hierarchy -top dsd_order_term_view

[strategy simple]
use sat
depth 1
