# Response bound with prompt neighbours
#
# Every ready is high and memory answers at once. Each requester sends one request of its
# choice in cycles up to 16. A line with open requests must get its next answer within 28
# cycles of its previous answer or of its first request.

[options]
mode bmc
depth 46
timeout 2700
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_RESPONSE_BOUND -GPROMPT=1 -GHANG=0 -GQUIESCE=0 -GTIMEOUT=4096 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=16 -GRESPONSE_BOUND=28 -F cha_formal.f --top cha_formal_top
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
