[gold]
read_slang gold/pdl_pkg.sv gold/pdl_mc_pkg.sv gold/pdl_fifo.sv gold/pdl_ram_1r1w.sv gold/pdl_mc_band.sv --top pdl_mc_band
prep -top pdl_mc_band

[gate]
read_slang gate/pdl_pkg.sv gate/pdl_mc_pkg.sv gate/pdl_fifo.sv gate/pdl_ram_1r1w.sv gate/pdl_mc_band.sv --top pdl_mc_band
prep -top pdl_mc_band

[collect *]
join *

[strategy sat]
use sat
depth 5
