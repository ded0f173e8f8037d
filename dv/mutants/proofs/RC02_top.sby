# RC02: the pipeline's release flag toward the writeback buffer is inverted
#
# The top level leaves the flag open and ties the writeback buffer's release input to 0, so the
# region cache runs at the formal size as two flat netlists, the original and the faulty one,
# each with its unused logic removed. Every register is cut into an input for its value and
# outputs for its next value, clock, reset and reset value, so the miter compares, for every
# state in which the two copies' registers agree and for every input, the top outputs and
# every register's next value, clock, reset and reset value. A pass shows that two copies which
# agree after reset agree forever. Registers with a reset agree after it, and registers and RAM
# words without one power up the same, as the two copies stand for one chip. The proof covers
# every state, reachable or not, and assumes nothing about the inputs, so it has no open task and
# no cover. Undefined constants are tied to 0 in both copies, because the solver would otherwise
# give each copy its own value for the same don't-care.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D CHA_FORMAL_SIZE -F @GOLD_LIST@ --top cha_rc_top
hierarchy -top cha_rc_top
proc
flatten
memory_map
opt_clean
rename cha_rc_top cha_rc02_gold
hierarchy -top cha_rc02_gold
read_slang -D CHA_FORMAL_SIZE -F @GATE_LIST@ --top cha_rc_top
proc cha_rc_top
flatten cha_rc_top
memory_map cha_rc_top
opt_clean cha_rc_top
rename cha_rc_top cha_rc02_fault
opt_dff -nodffe -nosdff
splitnets -driver
setundef -zero
expose -evert-dff
opt_clean
miter -equiv -flatten -make_assert cha_rc02_gold cha_rc02_fault cha_rc02_miter
hierarchy -top cha_rc02_miter
