# RC04: a new miss starts with its replay cursor marked valid
#
# The miss table runs twice at the formal size, the original and the faulty copy, with every input
# shared and free. Reset is asserted in the first cycle and is free after it. Every output of the
# two copies must match in every cycle. The RAM words and read registers, which have no reset,
# start equal in both copies. No interface rule is assumed.
#
# Task prove closes by k-induction with the invariant that holds from reset: every other register
# and RAM word of the two copies is equal, and the cursor flags are equal in every entry whose
# kind is replay or error, the only kinds under which the flag is read. Task reach covers both
# reads of the flag, the replay offer and a join to a replaying entry, and entries whose flags
# differed reaching the replay and error kinds. Task product repeats task prove at the product
# size and runs only when named (sby -f RC04_miss.sby product, in the fault's runner folder).

[tasks]
prove: default
reach: default
product

[options]
~reach: mode prove
~reach: depth 3
reach: mode cover
reach: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc04_miss_miter.sv --top cha_rc04_miss_miter
product: read_slang -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc04_miss_miter.sv --top cha_rc04_miss_miter
reach: read_slang -DCHA_FORMAL_SIZE -DCOVER_READS -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc04_miss_miter.sv --top cha_rc04_miss_miter
prep -top cha_rc04_miss_miter
flatten
memory_map
opt -fast
