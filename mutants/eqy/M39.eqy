[gold]
read_slang gold/pdl_pkg.sv gold/pdl_mc_pkg.sv gold/pdl_mc_wp.sv --top pdl_mc_wp
prep -top pdl_mc_wp

[gate]
read_slang gate/pdl_pkg.sv gate/pdl_mc_pkg.sv gate/pdl_mc_wp.sv --top pdl_mc_wp
prep -top pdl_mc_wp

[strategy sat]
use sat
depth 5
