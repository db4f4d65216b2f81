class hm_ref_filter;

  int unsigned handles;
  int unsigned filters;
  filter_idx_t idx       [];
  filter_cfg_t cfg       [];
  bit          blocked   [];
  bit          idx_poison[];
  bit          cfg_poison[];

  function new(int unsigned handles, int unsigned filters);
    this.handles = handles;
    this.filters = filters;
    idx = new[handles * NUM_PRIOS];
    idx_poison = new[handles * NUM_PRIOS];
    cfg = new[filters];
    blocked = new[filters];
    cfg_poison = new[filters];
    reset();
  endfunction

  function void reset();
    foreach (idx[i]) begin
      idx[i] = '0;
      idx_poison[i] = 0;
    end
    foreach (cfg[f]) begin
      cfg[f] = '0;
      blocked[f] = 0;
      cfg_poison[f] = 0;
    end
  endfunction

  function bit sdu_fail(int unsigned f, int unsigned length);
    return cfg[f].max_sdu != 0 && length > cfg[f].max_sdu;
  endfunction

  // Filter stage of one frame; returns 1 when the frame passed it
  function bit check(int unsigned f, int unsigned length, output reason_e reason, output bit sdu_ok,
                     output bit latch_set);
    latch_set = 0;
    sdu_ok = 0;
    reason = REASON_NONE;
    if (blocked[f]) begin
      reason = REASON_BLOCKED;
      return 0;
    end
    if (sdu_fail(f, length)) begin
      reason = REASON_SDU;
      if (cfg[f].block_en) begin
        blocked[f] = 1;
        latch_set  = 1;
      end
      return 0;
    end
    sdu_ok = 1;
    return 1;
  endfunction

endclass
