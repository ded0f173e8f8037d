# Region cache safety with a free accelerator and a free home
#
# Bounded model check from reset, fabric clock tied to the home clock. The accelerator
# sends loads and stores of its choice to eight lines of one home with unique tags and
# takes responses when it likes. The home enables the port once, returns credits, grants
# read-owns (or answers them with an error), completes writebacks and evicts, takes the
# cache's answers and data when it likes, and recalls owned lines, two at a time at most.
# Checked every cycle: every recall answered at most once with its data, every accelerator
# request answered at most once, no read-own for a line held, read or leaving, and no
# request without a credit.

[options]
mode bmc
depth 36
timeout 240
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_RC_PROVE -F cha_rc_formal.f --top cha_rc_formal_top
prep -top cha_rc_formal_top
flatten
memory_map
opt -fast
# Map to gates first, so that the cone of the properties leaves out the data paths
techmap
opt -fast
splitcells
splitnets -driver
opt_clean
select -set coi t:$check t:$assert t:$assume %u %u %ci*
delete @coi %n
opt_clean
# A RAM read in the cycle its word is written returns x, so every x becomes a free value
setundef -anyseq

[files]
cha_rc_formal.f
