# M48: a-priori path with iterative_q reset to 1
# Run from the repository root through prove.py, which writes the mutant copy.

[gold]
read_slang rtl/dsd_pkg.sv rtl/dsd_ram_1r1w.sv rtl/dsd_fifo.sv rtl/dsd_input_drain.sv rtl/dsd_input_seq.sv rtl/dsd_input_apri.sv rtl/dsd_input_unpack.sv rtl/dsd_input_apri_path.sv --top dsd_input_apri_path
prep -flatten -top dsd_input_apri_path

[gate]
read_slang rtl/dsd_pkg.sv rtl/dsd_ram_1r1w.sv rtl/dsd_fifo.sv rtl/dsd_input_drain.sv rtl/dsd_input_seq.sv rtl/dsd_input_apri.sv rtl/dsd_input_unpack.sv build/mutproof/M48/rtl/dsd_input_apri_path.sv --top dsd_input_apri_path
prep -flatten -top dsd_input_apri_path

# The flag is loaded at every accept and read only through the drain length,
# which the drain allowance loads in the cycle after an accept. Leaving the
# flag, accept_q and the length unmatched puts them in the partitions that load
# the allowance, so their proofs see that accept_q follows an accept.
[match *]
gold-nomatch /\$.*/
gold-nomatch iterative_q
gold-nomatch accept_q
gold-nomatch drain_length

[strategy sby]
use sby
depth 3
engine abc pdr
