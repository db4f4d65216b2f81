// One ATS step: eligibility time, residence check and the new bucket-empty and group times.
module hm_ats_step
  import hm_pkg::*;
  import hm_ats_pkg::*;
#(
    localparam int unsigned W = ATS_TIME_W
) (
    // Rows the op goes on from
    input  logic [       W-1:0] i_bet,
    input  logic [       W-1:0] i_get,
    // What the op does
    input  logic                i_frame,      // a frame that takes its step
    input  logic                i_raise_s,    // visit or read: raise BET to its floor
    input  logic                i_raise_g,
    input  logic                i_reset_s,    // host reset: BET at its floor
    input  logic                i_reset_g,
    // Terms formed before the step
    input  logic [       W-1:0] i_d,          // n x P
    input  logic [       W-1:0] i_d_neg,      // -d
    input  logic [       W-1:0] i_f,          // cbs x P
    input  logic [       W-1:0] i_d_ceil,     // d + 2^20 - 1
    input  logic [       W-1:0] i_a,
    input  logic [       W-1:0] i_a_ceil,     // a + 2^20 - 1
    input  logic [       W-1:0] i_a_d,        // a - d
    input  logic [       W-1:0] i_a_f,        // a - f
    input  logic [       W-1:0] i_a_fd,       // a - (f - d)
    input  logic [       W-1:0] i_fd,         // f - d
    input  logic [       W-1:0] i_f2d,        // f - 2d
    input  logic                i_f_ge_d,
    input  logic [       W-1:0] i_ar,         // a + max_residence x 2^20
    input  logic [       W-1:0] i_ar_d,       // a + max_residence x 2^20 - d
    input  logic [       W-1:0] i_floor_s,
    input  logic [       W-1:0] i_floor_g,
    // Results
    output logic [       W-1:0] o_bet,
    output logic [       W-1:0] o_get,
    output logic                o_residence,  // frame dropped, rows unchanged
    output logic [ATS_NS_W-1:0] o_elig
);

  // Sign of x - y, so below(x, y) is x < y in the modular order
  function automatic logic below(logic [W-1:0] x, logic [W-1:0] y);
    logic [W-1:0] diff;
    diff = x - y;
    return diff[W-1];
  endfunction

  // Sign of x + y - z, one carry-save level ahead of the adder
  function automatic logic below3(logic [W-1:0] x, logic [W-1:0] y, logic [W-1:0] z);
    logic [W-1:0] diff;
    diff = x + y - z;
    return diff[W-1];
  endfunction

  // CANDIDATES
  // T = BET + d. Every compare below is one subtraction of a term formed
  // before the step from BET or GET, so they run beside the addition.
  logic [W-1:0] t;
  logic [W-1:0] t_ceil;
  logic [W-1:0] g_ceil;
  logic [W-1:0] g_fd;  // GET - (f - d)
  logic [W-1:0] t_fd;  // T - (f - d) = BET - (f - 2d)

  assign t = i_bet + i_d;
  assign t_ceil = i_bet + i_d_ceil;
  assign g_ceil = i_get + CEIL_OFS;
  assign g_fd = i_get - i_fd;
  assign t_fd = i_bet - i_f2d;

  // COMPARES
  logic t_above_a;  // T > a
  logic g_above_a;  // GET > a
  logic t_above_g;  // T > GET
  logic t_late;  // T > a + R
  logic g_late;  // GET > a + R
  logic t_keeps_a;  // T >= a - (f - d)
  logic t_keeps_g;  // T >= GET - (f - d)
  logic s_floor;  // BET below its floor
  logic g_floor;

  assign t_above_a = below(i_a_d, i_bet);
  assign g_above_a = below(i_a, i_get);
  assign t_above_g = below3(i_get, i_d_neg, i_bet);
  assign t_late = below(i_ar_d, i_bet);
  assign g_late = below(i_ar, i_get);
  assign t_keeps_a = !below(i_bet, i_a_f);
  assign t_keeps_g = !below3(i_bet, i_f, i_get);
  assign s_floor = below(i_bet, i_floor_s);
  assign g_floor = below(i_get, i_floor_g);

  // MAXIMUM
  logic         sel_t;
  logic         sel_g;
  logic [W-1:0] e;
  logic [W-1:0] e_ceil;
  logic [W-1:0] bet_pass;

  assign sel_t = t_above_a && t_above_g;
  assign sel_g = !sel_t && g_above_a;

  always_comb begin
    if (sel_t) begin
      e = t;
      e_ceil = t_ceil;
      bet_pass = i_f_ge_d ? t : t_fd;
    end else if (sel_g) begin
      e = i_get;
      e_ceil = g_ceil;
      bet_pass = t_keeps_g ? t : g_fd;
    end else begin
      e = i_a;
      e_ceil = i_a_ceil;
      bet_pass = t_keeps_a ? t : i_a_fd;
    end
  end

  assign o_residence = i_frame && (t_late || g_late);
  assign o_elig = e_ceil[W-1:ATS_FRAC];

  logic unused_ceil;
  assign unused_ceil = ^e_ceil[ATS_FRAC-1:0];

  // NEW ROWS
  always_comb begin
    o_bet = i_bet;
    o_get = i_get;
    if (i_frame && !(t_late || g_late)) begin
      o_bet = bet_pass;
      o_get = e;
    end
    if (i_reset_s || (i_raise_s && s_floor)) begin
      o_bet = i_floor_s;
    end
    if (i_reset_g || (i_raise_g && g_floor)) begin
      o_get = i_floor_g;
    end
  end

endmodule
