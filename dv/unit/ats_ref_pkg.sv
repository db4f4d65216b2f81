package ats_ref_pkg;
  import hm_pkg::*;

  typedef logic [ATS_TIME_W-1:0] ats_time_t;

  localparam ats_time_t D = ats_time_t'(1) << 67;
  localparam ats_time_t LAG = ats_time_t'(1) << 33;
  localparam ats_time_t LEAD = ats_time_t'(1) << 53;

  // Outcome of a frame at the step, with the rows it leaves
  typedef struct packed {
    ats_time_t           bet;
    ats_time_t           get;
    logic                residence;
    logic [ATS_NS_W-1:0] elig;
  } ats_step_t;

  // Two times compare through their difference taken as a signed number
  function automatic logic later(ats_time_t x, ats_time_t y);
    ats_time_t diff;
    diff = x - y;
    return !diff[ATS_TIME_W-1] && (diff != '0);
  endfunction

  function automatic ats_time_t latest(ats_time_t x, ats_time_t y);
    return later(y, x) ? y : x;
  endfunction

  function automatic ats_time_t bet_floor(ats_time_t tau);
    return tau - LAG - D;
  endfunction

  function automatic ats_time_t get_floor(ats_time_t tau);
    return tau - LAG;
  endfunction

  function automatic ats_time_t bet_lost(ats_time_t tau);
    return tau + LEAD + D;
  endfunction

  function automatic ats_time_t get_lost(ats_time_t tau);
    return tau + LEAD;
  endfunction

  // Steps 1 to 3 of the scheduler state machine for a frame of n octets
  function automatic ats_step_t frame_step(
      ats_time_t bet, ats_time_t get, ats_time_t a, int unsigned n, logic [ATS_BYTE_TIME_W-1:0] p,
      logic [BURST_W-1:0] cbs, logic [ATS_RES_W-1:0] max_residence);
    ats_step_t r;
    ats_time_t d;
    ats_time_t f;
    ats_time_t t;
    ats_time_t e;
    ats_time_t limit;
    ats_time_t rounded;
    d = ats_time_t'(n) * ats_time_t'(p);
    f = ats_time_t'(cbs) * ats_time_t'(p);
    t = bet + d;
    e = latest(latest(a, get), t);
    limit = ats_time_t'(max_residence) << ATS_FRAC;
    rounded = (e >> ATS_FRAC) + ((e[ATS_FRAC-1:0] != '0) ? 1 : 0);
    r.bet = bet;
    r.get = get;
    r.elig = rounded[ATS_NS_W-1:0];
    r.residence = (e - a) > limit;
    if (!r.residence) begin
      r.get = e;
      r.bet = latest(t, e - (f - d));
    end
    return r;
  endfunction

endpackage
