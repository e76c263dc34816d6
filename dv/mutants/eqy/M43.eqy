# M43: intake sequence logic with judge_done_q reset to 1, proved in the channel intake
# Run from the repository root through prove.py, which writes the mutant copy.

[gold]
read_slang rtl/dsd_pkg.sv rtl/dsd_input_seq.sv rtl/dsd_input_chan.sv --top dsd_input_chan
prep -flatten -top dsd_input_chan

[gate]
read_slang rtl/dsd_pkg.sv build/mutproof/M43/rtl/dsd_input_seq.sv rtl/dsd_input_chan.sv --top dsd_input_chan
prep -flatten -top dsd_input_chan

# The flag is written on every entry to INTAKE_DONE and read only in that
# state. Leaving it and every copy of the state and its next value unmatched
# puts the state register, its next-state logic and the flag in one partition.
# PDR is used there because k-induction cannot close it, since INTAKE_DONE may
# hold for any number of cycles without the flag being read.
[match *]
gold-nomatch /\$.*/
gold-nomatch /.*judge_done_q/
gold-nomatch /.*state_q/
gold-nomatch /.*state_next/
gold-nomatch /.*intake_state.*/
gold-nomatch state

# The state decodes on the ports are cut points, and prep merges the same
# compares inside the framing logic with them, so hold_pop takes their logic
[partition *]
amend chan_ctrl_done hold_pop
amend chan_ctrl_idle hold_pop

# Wide buses as one partition each
[collect *]
group /.*hold_q.*/
group hold_data
group s_axis_chan_tdata
group chan_fifo_data

[strategy sby]
use sby
depth 3
engine abc pdr
