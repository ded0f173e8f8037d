# Safety with prompt neighbours
#
# As safety.sby, but every ready is high, memory answers at once, no region hangs, and each
# requester sends one request of its choice in cycles up to 16 after reset. The depth
# reaches a region that owns a line and is quiesced while it owns it (reach.sby).

[options]
mode bmc
depth 32
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_ONE_OWNER -DCHA_PROVE_INCLUSION -DCHA_PROVE_ONE_RESPONSE -GPROMPT=1 -GHANG=0 -GTIMEOUT=4096 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=16 -F cha_formal.f --top cha_formal_top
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
