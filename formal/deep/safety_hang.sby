# Safety with prompt neighbours and hanging regions
#
# As safety_prompt.sby, but each region may stop answering for good with a 4-cycle timeout,
# so failures, poisoned lines and the scrub meet the handovers.

[options]
mode bmc
depth 46
timeout 14400
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_ONE_OWNER -DCHA_PROVE_INCLUSION -DCHA_PROVE_ONE_RESPONSE -GPROMPT=1 -GHANG=1 -GTIMEOUT=4 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=16 -F cha_formal.f --top cha_formal_top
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
