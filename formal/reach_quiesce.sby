# Reach: a quiesce with both credits in flight, then re-enable
#
# Prompt neighbours. Region 0 reads line 0 to own it, then sends a write-partial of line 0
# and a read-own of line 1, and software quiesces region 0 while both are in flight and
# line 0 is still owned. Once region 0 is isolated, software enables it again.

[options]
mode cover
depth 110
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER_QUIESCE -GPROMPT=1 -GHANG=0 -GMEMORY_ERRORS=0 -GREQUESTERS=3'b001 -GSCENARIO=3 -F cha_formal.f --top cha_formal_top
script preset.ys
prep -top cha_formal_top
flatten
memory_map
opt -fast
splitcells
splitnets -driver
opt_clean
select -set coi t:$check t:$cover t:$assume %u %u %ci*
delete @coi %n
opt_clean

[files]
cha_formal.f
preset.ys
