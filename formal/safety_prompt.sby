# Safety with prompt neighbours
#
# Bounded model check from reset. Every ready is high and memory answers at once, each
# requester sends up to two requests of its choice at any cycle, each region may stop
# answering for good with a 4-cycle timeout, and software may quiesce region 0 and enable
# it again. The depth reaches a handover of a line from a region to the host
# (reach_trip.sby). Checked every cycle: one owner per line, inclusion, exactly one answer
# per request, and the invariants.

[options]
mode bmc
depth 56
timeout 2700
multiclock off

[engines]
abc bmc3

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_ONE_OWNER -DCHA_PROVE_INCLUSION -DCHA_PROVE_ONE_RESPONSE -GPROMPT=1 -GMEMORY_ERRORS=0 -GREQUEST_BUDGET=2 -F cha_formal.f --top cha_formal_top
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
