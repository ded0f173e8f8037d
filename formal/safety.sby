# Safety proofs at the formal size
#
# Bounded model check of cha_formal_top from reset, to the depth below in cycles. Cycles 0
# to 29 are a fixed opening: reset, the filter clear, software opens window 0 of both regions
# and enables them, the host reads line 1 unique and writes it, and region 0 reads line 0
# for ownership and writes it. In cycles 30 to 35 each requester may then send one request
# of its choice (line, and an opcode legal for its state), and stores and data beat order
# stay free to the end. Neighbours are prompt: every message is taken at once and memory
# answers at once. The earliest handover of an owned line to the host falls in cycle 54
# (reach.sby), inside the depth. Checked every cycle: at most one owner per line, no grant
# or write-partial data request while another requester holds the line, and every answer
# fits exactly one open request of the requester that receives it.

[options]
mode bmc
depth 56
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_ONE_OWNER -DCHA_PROVE_INCLUSION -DCHA_PROVE_ONE_RESPONSE -F cha_formal.f --top cha_formal_top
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
