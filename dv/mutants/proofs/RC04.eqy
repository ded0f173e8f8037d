# RC04: a new miss starts with its replay cursor marked valid
#
# The cursor flag is read only while the entry replays or ends with errors, and every change into
# those kinds loads the flag with 1. The flags and the entry kinds are left unmatched so that the
# proof carries them together.

[gold]
read_slang -D CHA_FORMAL_SIZE -F @GOLD_LIST@ --top cha_rc_miss
prep -top cha_rc_miss
memory_map
flatten

[gate]
read_slang -D CHA_FORMAL_SIZE -F @GATE_LIST@ --top cha_rc_miss
prep -top cha_rc_miss
memory_map
flatten

[match cha_rc_miss]
gold-nomatch cursor_valid_q
gold-nomatch kind_q
gold-nomatch valid_q

[strategy sat]
use sat
depth 4
