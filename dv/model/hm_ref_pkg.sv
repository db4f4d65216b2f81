package hm_ref_pkg;
  import hm_pkg::*;

  `include "hm_ref_meter.svh"
  `include "hm_ref_gate.svh"
  `include "hm_ref_env.svh"

endpackage
