# Safety with free requesters
#
# Bounded model check from reset. After the setup, each requester may send in every cycle
# any request legal for its own line states within its credits, every ready of the
# requesters and of memory is free, memory may answer with errors and poison, each region
# may stop answering for good with a 4-cycle timeout, and software may quiesce region 0 and
# enable it again. Checked every cycle: one owner per line, inclusion, exactly one answer
# per request, and the invariants.

[options]
mode bmc
depth 26
timeout 2700
multiclock off

[engines]
abc bmc3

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
