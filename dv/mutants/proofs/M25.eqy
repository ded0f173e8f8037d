# M25: the walk flag of the filter's last pipeline stage resets to 1
#
# The flag is read only together with the stage's valid flag, which resets to 0, and both are
# loaded from the stage before in every cycle. The two flags are left unmatched so that the proof
# carries them together. The filter RAM is a black box, the same on both sides.

[gold]
read_slang --empty-blackboxes -F @GOLD_BOX_LIST@ --top cha_snoop_filter
prep -top cha_snoop_filter
flatten

[gate]
read_slang --empty-blackboxes -F @GATE_BOX_LIST@ --top cha_snoop_filter
prep -top cha_snoop_filter
flatten

[match cha_snoop_filter]
gold-nomatch c5_walk_q
gold-nomatch c5_valid_q

[strategy sat]
use sat
depth 4
