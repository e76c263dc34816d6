# M51: a-priori path with iterative_q reset to 1
# Run from the repository root through prove.py, which writes the mutant copy.

[gold]
read_slang rtl/dsd_pkg.sv rtl/dsd_ram_1r1w.sv rtl/dsd_fifo.sv rtl/dsd_input_drain.sv rtl/dsd_input_seq.sv rtl/dsd_input_apri.sv rtl/dsd_input_unpack.sv rtl/dsd_input_apri_path.sv --top dsd_input_apri_path
prep -flatten -top dsd_input_apri_path

[gate]
read_slang rtl/dsd_pkg.sv rtl/dsd_ram_1r1w.sv rtl/dsd_fifo.sv rtl/dsd_input_drain.sv rtl/dsd_input_seq.sv rtl/dsd_input_apri.sv rtl/dsd_input_unpack.sv build/mutproof/M51/rtl/dsd_input_apri_path.sv --top dsd_input_apri_path
prep -flatten -top dsd_input_apri_path

# The flag is loaded at every accept and read only through the drain length,
# which the drain allowance loads in the cycle after an accept. Leaving the
# flag, accept_q and every name of the length and the load unmatched puts them
# in the partitions that load the allowance, so their proofs see that accept_q
# follows an accept.
[match *]
gold-nomatch /\$.*/
gold-nomatch iterative_q
gold-nomatch accept_q
gold-nomatch /.*drain_length/
gold-nomatch /.*drain_load/
gold-nomatch /.*length_load/

# Wide buses as one partition each
[collect *]
group /.*window_bytes.*/
group /.*jp_cfg.*/
group /.*inbuf_rot_apri/
group /.*seq_intake_data/
group /.*s_axis_data/
group /.*hold_data/
group /.*hold_q.*/
group /.*s_axis_apri_tdata/
group /.*apri_fifo_data/
group /.*in_data/
group /.*out_data/
group /.*ram_read_data/
group /.*fifo_unpack_data/
group /.*window_q/

[strategy sby]
use sby
depth 3
engine abc pdr
