# Core recall bound with one recall at a time
#
# The environment of rc_core_safety.sby, except that the home recalls one line at a time
# and takes every answer and data beat of the cache at once. A recall must be answered on
# the home port within 12 cycles of the cycle it was taken. The other three properties
# are checked as in rc_core_safety.sby.

[options]
mode bmc
depth 32
timeout 1800
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_RC_PROVE -GCORE=1 -GENABLE_FIRST=1 -GPROMPT=1 -GRECALLS=1 -GRECALL_BOUND=12 -F cha_rc_formal.f --top cha_rc_formal_top
prep -top cha_rc_formal_top
# Cut the requests from the fabric crossing, which the environment then drives
select -assert-count 2 w:u_rc.cdc_pipe_req_valid w:u_rc.cdc_pipe_req
cutpoint w:u_rc.cdc_pipe_req_valid w:u_rc.cdc_pipe_req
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
