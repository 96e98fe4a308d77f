# The faulty bank bit drives nothing, so it is left out of the match and every other net is
# matched by name.
[gold]
read_slang -D SYNTHESIS --allow-toplevel-iface-ports -G NUM_ACCOUNTS=4 --top ptg_throttle -F gold/dv/mutants/equiv/throttle.f
prep -flatten -top ptg_throttle
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --allow-toplevel-iface-ports -G NUM_ACCOUNTS=4 --top ptg_throttle -F gate/dv/mutants/equiv/throttle.f
prep -flatten -top ptg_throttle
memory_map
opt_clean

[match *]
gold-nomatch account_table.bank

[collect *]
join *

[strategy sat]
use sat
depth 5
