[options]
mode cover
depth 36
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER -F cha_formal.f --top cha_formal_top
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
