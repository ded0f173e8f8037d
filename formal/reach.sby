# Reach of the prompt safety depth
#
# Cover points in the environment of safety_prompt.sby: region 0 owns line 0, software
# quiesces region 0 while it owns a line, and a line with open requests waits 16 cycles for
# its next answer. Each must be reached within the depth of safety_prompt.sby.

[options]
mode cover
depth 32
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER -GPROMPT=1 -GHANG=0 -GTIMEOUT=4096 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=16 -F cha_formal.f --top cha_formal_top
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
