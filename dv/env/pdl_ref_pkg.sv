package pdl_ref_pkg;
  import pdl_pkg::*;

  `include "pdl_ref_model.sv"

endpackage
