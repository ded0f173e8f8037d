# M24: the injected-command output of the scheduler without a hold register is tied to 1
#
# The tracker builds that scheduler variant only for snoop commands and responses, and leaves
# its injected-command output unconnected in both, so nothing reads the changed value. The
# unconnected nets are left unmatched, and every output and register of the tracker must match.
# The proof runs at the formal size to keep the number of partitions small, because the argument
# does not depend on the sizes.

[gold]
read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ --top cha_tracker
prep -top cha_tracker
flatten

[gate]
read_slang -DCHA_FORMAL_SIZE -F @GATE_LIST@ --top cha_tracker
prep -top cha_tracker
flatten

[match cha_tracker]
gold-nomatch snoop_inject_unused
gold-nomatch response_inject_unused
gold-nomatch *inject_taken_o

[strategy sat]
use sat
depth 2
