# Recall bound with one recall at a time
#
# The environment of rc_safety_started.sby, except that the home recalls one line at a time and
# takes every answer and data beat of the cache at once. A recall must be answered on the
# home port within 12 cycles of the cycle it was taken. The other three properties are
# checked as in rc_safety.sby.

[options]
mode bmc
depth 37
timeout 1800
multiclock off

[engines]
abc bmc3

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_RC_PROVE -GPROMPT=1 -GRECALLS=1 -GRECALL_BOUND=12 -GENABLE_FIRST=1 -F cha_rc_formal.f --top cha_rc_formal_top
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
