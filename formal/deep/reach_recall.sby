# Reach: a host request recalls a line that a region owns
#
# The environment of safety_recall.sby and safety_trip.sby. Region 0 must take a recall of
# line 0 while it owns the line and the host waits for it, within the depth of
# safety_recall.sby.

[options]
mode cover
depth 48
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER_RECALL -GPROMPT=1 -GSCENARIO=1 -GREQUESTERS=3'b101 -F cha_formal.f --top cha_formal_top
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
