# Reach: a line from a region to the host and back
#
# Prompt neighbours. Region 0 reads line 0 to own it, the host then reads it, and region 0
# reads it again once the host holds it. Every request is a free choice of the safety
# environment, so the trace is one of its runs.

[options]
mode cover
depth 90
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER_TRIP -GPROMPT=1 -GHANG=0 -GQUIESCE=0 -GMEMORY_ERRORS=0 -GREQUESTERS=3'b101 -GSCENARIO=1 -F cha_formal.f --top cha_formal_top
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
