# Quiesce bound with a region request in flight
#
# Every ready is high and memory answers at once. Region 0 sends one request of its choice
# in cycles up to 18 after reset, and software orders the quiesce of region 0 in cycle 16
# or 17. The quiesce-done interrupt must rise within 56 cycles of the command, and region
# 0 must then hold no line and have no open request.

[options]
mode bmc
depth 78
timeout 14400
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_QUIESCE -GPROMPT=1 -GHANG=0 -GQUIESCE=1 -GTIMEOUT=4096 -GREQUESTERS=1 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=18 -GQUIESCE_WINDOW=17 -GQUIESCE_BOUND=56 -F cha_formal.f --top cha_formal_top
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
