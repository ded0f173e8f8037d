# Safety with free requesters, by induction
#
# The environment of safety.sby. The induction step starts from any state in which one
# owner, inclusion, exactly one answer and the invariants held for 12 cycles, and must
# show they hold in the next.

[options]
mode prove
depth 12
timeout 7200
multiclock off

[engines]
smtbmc yices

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
