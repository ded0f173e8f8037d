# RC02: the pipeline's release flag toward the writeback buffer is inverted
#
# The top level leaves that output open and ties the writeback buffer's release input to 0, so
# the proof runs on the whole region cache, where the flag drives nothing.

[gold]
read_slang -D CHA_FORMAL_SIZE -F @GOLD_LIST@ --top cha_rc_top
prep -top cha_rc_top
memory_map
flatten
opt_clean

[gate]
read_slang -D CHA_FORMAL_SIZE -F @GATE_LIST@ --top cha_rc_top
prep -top cha_rc_top
memory_map
flatten
opt_clean

[strategy sat]
use sat
depth 4
