# RC29: the kill flag of the pipeline's first stage resets to 1
#
# The pipeline runs twice at the formal size, the original and the faulty copy, with every input
# shared and free, reset in the first cycle and free after it. Every output must match in every
# cycle. The helper assertions of the miter, proved with it by k-induction in task proof, hold
# every register and RAM word of the two copies alike, and each stage's kill flag alike while the
# stage is valid. Task trace checks the same assertions from reset for eight cycles, so that a
# fault which changes the outputs ends with a trace from reset rather than an induction failure.
# Task reach covers the differing flags after reset and the places that read a kill flag.

[tasks]
proof
trace
reach

[options]
proof: mode prove
proof: depth 1
trace: mode bmc
trace: depth 8
reach: mode cover
reach: depth 6

[engines]
smtbmc bitwuzla

[script]
proof: read_slang -D CHA_FORMAL_SIZE -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc29_pipe_miter.sv --top cha_rc29_pipe_miter
trace: read_slang -D CHA_FORMAL_SIZE -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc29_pipe_miter.sv --top cha_rc29_pipe_miter
reach: read_slang -D CHA_FORMAL_SIZE -D COVER_KILL -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc29_pipe_miter.sv --top cha_rc29_pipe_miter
prep -top cha_rc29_pipe_miter
flatten
memory_map
opt -fast
