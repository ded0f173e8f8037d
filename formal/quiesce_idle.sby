# Quiesce bound of an idle region
#
# Every ready is high and memory answers at once. No requester sends a request, and
# software quiesces region 0 in a cycle up to 8. The quiesce-done interrupt must rise
# within 40 cycles of the command, and the command is written by cycle 10, so every
# deadline falls within the depth.

[options]
mode bmc
depth 54
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_QUIESCE -GPROMPT=1 -GHANG=0 -GMEMORY_ERRORS=0 -GREENABLE=0 -GREQUESTERS=3'b000 -GQUIESCE_WINDOW=8 -GQUIESCE_BOUND=40 -F cha_formal.f --top cha_formal_top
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
