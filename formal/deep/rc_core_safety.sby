# Region cache core safety with a free accelerator and a free home
#
# Bounded model check from reset of the cache below the fabric crossing: the proof cuts
# the crossing's request outputs, and the environment drives them with loads and stores of
# its choice to eight lines of one home, held until the pipeline takes them, with unique
# tags, starting 4 cycles after the home has enabled the port in the first cycle after
# reset, once the abort of that enable has passed. The home returns credits, grants
# read-owns (or answers them with an error), completes writebacks and evicts, takes the
# cache's answers and data when it likes, and recalls owned lines, two at a time at most.
# Checked every cycle: every recall answered at most once with its data, every request
# answered at most once, no read-own for a line held, read or leaving, and no request
# without a credit.

[options]
mode bmc
depth 32
timeout 1800
multiclock off

[engines]
abc bmc3

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_RC_PROVE -GCORE=1 -GENABLE_FIRST=1 -F cha_rc_formal.f --top cha_rc_formal_top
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
