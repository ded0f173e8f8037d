# Quiesce bound with both credits in flight and a line to recall
#
# Every ready is high and memory answers at once. Region 0 reads line 0 to own it, may store
# into it, then sends a write-partial of line 0 and a read-own of line 1, all up to cycle 32,
# and software may quiesce region 0 in any cycle up to 32, from before the first request to
# after both credits are in flight with line 0 still owned. The quiesce-done interrupt must
# rise within 80 cycles of the command. The command is written by cycle 34, so every
# deadline falls within the depth.

[options]
mode bmc
depth 118
timeout 7000
multiclock off

[engines]
abc bmc3

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_QUIESCE -GPROMPT=1 -GHANG=0 -GMEMORY_ERRORS=0 -GREENABLE=0 -GREQUESTERS=3'b001 -GREQUEST_BUDGET=3 -GREQUEST_WINDOW=32 -GQUIESCE_WINDOW=32 -GSCENARIO=4 -GQUIESCE_BOUND=80 -F cha_formal.f --top cha_formal_top
script preset.ys
prep -top cha_formal_top
flatten
memory_map
opt -fast
splitcells
splitnets -driver
opt_clean
select -set coi t:$check t:$assert t:$assume %u %u %ci*
delete @coi %n
opt_clean

[files]
cha_formal.f
preset.ys
