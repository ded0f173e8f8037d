# M19: the recall flag of a snoop engine timer resets to 1
#
# The flag is read only while its timer is active, and an inactive timer restarts, which loads
# the flag, before anything uses it. The timer flags are left unmatched so that the proof carries
# them and their timer state together, from any state, through the induction.

[gold]
read_slang -F @GOLD_LIST@ --top cha_snoop_engine
prep -top cha_snoop_engine
flatten

[gate]
read_slang -F @GATE_LIST@ --top cha_snoop_engine
prep -top cha_snoop_engine
flatten

[match cha_snoop_engine]
gold-nomatch *.timer_recall_q
gold-nomatch *.timer_active_q
gold-nomatch *.timer_region_q
gold-nomatch *.restart
gold-nomatch *.expire

[strategy sat]
use sat
depth 4
