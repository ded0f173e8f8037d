# M34: the data flag of a snoop engine answer collector resets to 1
#
# The flag is read only while its collector is valid, and a collector becomes valid only by a
# start, which clears the flag in the same cycle. The collector flags are left unmatched so that
# the proof carries them and the valid flag together, from any state, through the induction.

[gold]
read_slang -F @GOLD_LIST@ --top cha_snoop_engine
prep -top cha_snoop_engine
flatten

[gate]
read_slang -F @GATE_LIST@ --top cha_snoop_engine
prep -top cha_snoop_engine
flatten

[match cha_snoop_engine]
gold-nomatch *.rsp_data_q
gold-nomatch *.rsp_seen_q
gold-nomatch *.out_valid_q
gold-nomatch *.beat_seen_q

[strategy sat]
use sat
depth 4
