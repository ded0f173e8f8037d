# RC29: the kill flag of the pipeline's first stage resets to 1
#
# The flag matters only with the stage valid, which resets to 0, and the stage loads or clears
# the flag in the first cycle after reset. The stage flags and the kill flag of the next stage,
# which copies it every cycle, are left unmatched so that the proof carries them together. The
# tag, state and data arrays are a black box, the same on both sides.

[gold]
read_slang -D CHA_FORMAL_SIZE -F @GOLD_LIST@ --top cha_rc_pipe
hierarchy -top cha_rc_pipe
blackbox cha_rc_arrays
prep -top cha_rc_pipe
flatten

[gate]
read_slang -D CHA_FORMAL_SIZE -F @GATE_LIST@ --top cha_rc_pipe
hierarchy -top cha_rc_pipe
blackbox cha_rc_arrays
prep -top cha_rc_pipe
flatten

[match cha_rc_pipe]
gold-nomatch s1_killed_q
gold-nomatch s1_valid_q
gold-nomatch s2_killed_q
gold-nomatch s2_valid_q

[strategy sat]
use sat
depth 4
