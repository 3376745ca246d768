[gold]
read_slang gold/pdl_pkg.sv gold/pdl_mc_pkg.sv gold/pdl_fifo.sv gold/pdl_ram_1r1w.sv gold/pdl_mc_band.sv --top pdl_mc_band
prep -top pdl_mc_band

[gate]
read_slang gate/pdl_pkg.sv gate/pdl_mc_pkg.sv gate/pdl_fifo.sv gate/pdl_ram_1r1w.sv gate/pdl_mc_band.sv --top pdl_mc_band
prep -top pdl_mc_band

# The fault is the reset value of started_q, which can_fill hides while no row
# is held. The fill state stays unmatched, so that its partitions keep that
# invariant from reset, and is proved with PDR.
[match pdl_mc_band]
gold-nomatch started_q
gold-nomatch can_fill
gold-nomatch held_q

# One partition per net, not per bit of the row buffers
[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
