# Reach of the free safety depth
#
# Cover points in the environment of safety.sby: the host holds a line, and region 0 has
# requests open on both lines. Each must be reached within the depth of safety.sby.

[options]
mode cover
depth 26
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER_FREE -F cha_formal.f --top cha_formal_top
script preset.ys
cd cha_formal_top
connect -port $driver$u_cha_top.u_regs.timeout_q AD 24'd4
cd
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
