# Safety with prompt neighbours, past a recall for the host
#
# Every ready of the requesters and of memory is high and memory answers at once, with RRESP
# and BRESP errors and RPOISON free. Region 0 reads line 0 to own it, the host then reads it,
# and region 0 reads it again once the host holds it, each request as soon as the line states
# allow. Each region may stop answering for good with a 4-cycle timeout, and software may
# quiesce region 0 and enable it again, in any cycle. Checked every cycle: one owner per line,
# inclusion, exactly one answer per request, and the invariants. The depth holds the recall of
# line 0 for the host, which reach_recall.sby covers in this environment, and the answer to it.

[options]
mode bmc
depth 48
timeout 3600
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
