# Safety with free requesters, unbounded
#
# The environment of safety.sby. PDR searches for an inductive strengthening of one owner,
# inclusion, exactly one answer and each invariant, which would prove them in every
# reachable state. It works on each assertion in turn and reports those it proves.

[options]
mode prove
timeout 2400
multiclock off

[engines]
abc pdr

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_ONE_OWNER -DCHA_PROVE_INCLUSION -DCHA_PROVE_ONE_RESPONSE -F cha_formal.f --top cha_formal_top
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
select -set coi t:$check t:$assert t:$assume %u %u %ci*
delete @coi %n
opt_clean

[files]
cha_formal.f
preset.ys
