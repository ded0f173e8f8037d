# Region drained at the quiesce-done interrupt
#
# The environment of the quiesce bound proof (quiesce.sby in the deep set). When the
# quiesce-done interrupt rises, region 0 must hold no line and have no open request,
# including a request that region 0 sends in the cycle its drain would end.

[options]
mode bmc
depth 26
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_DRAINED -GPROMPT=1 -GHANG=0 -GMEMORY_ERRORS=0 -GREENABLE=0 -GREQUESTERS=3'b001 -GREQUEST_BUDGET=3 -GREQUEST_WINDOW=28 -GQUIESCE_WINDOW=28 -F cha_formal.f --top cha_formal_top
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
