[options]
mode bmc
depth 34
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_ONE_OWNER -DCHA_PROVE_INCLUSION -DCHA_PROVE_ONE_RESPONSE -F cha_formal.f --top cha_formal_top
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
