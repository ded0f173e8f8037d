# Safety with prompt neighbours, through a line's trip to the host and back
#
# The environment and properties of safety_recall.sby, checked to a depth that holds region 0's
# second read of line 0 after the host has held it.

[options]
mode bmc
depth 94
timeout 6600
multiclock off

[engines]
abc bmc3

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_ONE_OWNER -DCHA_PROVE_INCLUSION -DCHA_PROVE_ONE_RESPONSE -GPROMPT=1 -GSCENARIO=1 -GREQUESTERS=3'b101 -F cha_formal.f --top cha_formal_top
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
