[gold]
read_slang gold/pdl_pkg.sv gold/pdl_mc_pkg.sv gold/pdl_fifo.sv gold/pdl_mc_out.sv --top pdl_mc_out
prep -top pdl_mc_out

[gate]
read_slang gate/pdl_pkg.sv gate/pdl_mc_pkg.sv gate/pdl_fifo.sv gate/pdl_mc_out.sv --top pdl_mc_out
prep -top pdl_mc_out

# The faulted sink is read by nothing, so it is left out of the matching and
# only the nets that reach an output are compared
[match pdl_mc_out]
gold-nomatch unused_bits

# One partition per net, not per bit of the output queues
[collect *]
join *

[strategy sat]
use sat
depth 5
