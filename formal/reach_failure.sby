# Reach: a region failure poisons a line that the host waits for
#
# Prompt neighbours and a 4-cycle timeout. Region 1 reads line 0 to own it, the host reads
# it, and region 1 stops answering once the host's request is in. The host must then
# receive the line poisoned.

[options]
mode cover
depth 72
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER_FAILURE -GPROMPT=1 -GHANG=1 -GQUIESCE=0 -GMEMORY_ERRORS=0 -GREQUESTERS=3'b110 -GSCENARIO=2 -F cha_formal.f --top cha_formal_top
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
