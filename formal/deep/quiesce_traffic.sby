# Quiesce bound with every requester in flight
#
# As quiesce.sby, but the host and both regions each send one request of their choice in
# cycles up to 18. The quiesce-done interrupt must rise within 96 cycles of the command.

[options]
mode bmc
depth 118
timeout 14400
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_QUIESCE -GPROMPT=1 -GHANG=0 -GQUIESCE=1 -GTIMEOUT=4096 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=18 -GQUIESCE_WINDOW=17 -GQUIESCE_BOUND=96 -F cha_formal.f --top cha_formal_top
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
