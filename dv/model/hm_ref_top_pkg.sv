package hm_ref_top_pkg;
  import hm_pkg::*;
  import hm_ref_pkg::*;

  `include "hm_ref_sid.svh"
  `include "hm_ref_filter.svh"
  `include "hm_ref_stats.svh"
  `include "hm_ref_seqrec.svh"
  `include "hm_ref_ats.svh"
  `include "hm_ref_psfp.svh"

endpackage
