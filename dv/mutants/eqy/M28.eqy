# M28: scaling frame taking the smallest modulation on <= instead of <
# Run from the repository root through prove.py, which writes the mutant copy.

[gold]
read_slang rtl/dsd_pkg.sv rtl/dsd_qr_pkg.sv rtl/dsd_qr_scale.sv --top dsd_qr_scale
prep -top dsd_qr_scale
rename -enumerate -pattern cut_% t:$mul t:$shl t:$shr t:$sshl t:$sshr
read_verilog -lib dv/mutants/eqy/cut_boxes.v
techmap -map dv/mutants/eqy/cut_map.v t:$mul t:$shl t:$shr t:$sshl t:$sshr
hierarchy -top dsd_qr_scale

[gate]
read_slang rtl/dsd_pkg.sv rtl/dsd_qr_pkg.sv build/mutproof/M28/rtl/dsd_qr_scale.sv --top dsd_qr_scale
prep -top dsd_qr_scale
rename -enumerate -pattern cut_% t:$mul t:$shl t:$shr t:$sshl t:$sshr
read_verilog -lib dv/mutants/eqy/cut_boxes.v
techmap -map dv/mutants/eqy/cut_map.v t:$mul t:$shl t:$shr t:$sshl t:$sshr
hierarchy -top dsd_qr_scale

# A tie only rewrites min_exp with the value it holds, so every register and
# min_exp itself can stay matched and each partition is combinational.
[match dsd_qr_scale]
gold-nomatch /\$.*/

# Wide buses as one partition each
[collect dsd_qr_scale]
group st_q
group in_state
group out_state
group /scale_prod.*/
group /scale_item.*/
group /noise_.*_p[12]/

# Partitions that are the same logic on both sides close by SAT at once
[strategy simple]
use sat
depth 1

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
