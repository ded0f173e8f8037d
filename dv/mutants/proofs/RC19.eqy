# RC19: the recalled flag of a writeback entry resets to 1
#
# The flag is read only for an entry in use, and an allocation clears it. The flags and the entry
# states are left unmatched so that the proof carries them together. The line data RAM is a black
# box, the same on both sides.

[gold]
read_slang -D CHA_FORMAL_SIZE --empty-blackboxes -F @GOLD_BOX_LIST@ --top cha_rc_wb
prep -top cha_rc_wb
flatten

[gate]
read_slang -D CHA_FORMAL_SIZE --empty-blackboxes -F @GATE_BOX_LIST@ --top cha_rc_wb
prep -top cha_rc_wb
flatten

[match cha_rc_wb]
gold-nomatch *recalled_q*
gold-nomatch *state_q*

[strategy sat]
use sat
depth 4
