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
  logic         sel_a;
  logic [W-1:0] e_ceil;

  assign sel_t = t_above_a && t_above_g;
  assign sel_g = !sel_t && g_above_a;
  assign sel_a = !sel_t && !g_above_a;

  always_comb begin
    if (sel_t) begin
      e_ceil = t_ceil;
    end else if (sel_g) begin
      e_ceil = g_ceil;
    end else begin
      e_ceil = i_a_ceil;
    end
  end

  assign o_residence = i_frame && (t_late || g_late);
  assign o_elig = e_ceil[W-1:ATS_FRAC];

  logic unused_ceil;
  assign unused_ceil = ^e_ceil[ATS_FRAC-1:0];

  // NEW ROWS
  // Each new row is one AND-OR of its candidates, so the compares reach the
  // row through a single level of selects. The selects are exclusive,
  // because a frame never resets or raises a row.
  logic go;
  logic s_low;
  logic g_low;
  logic s_t;
  logic s_t_fd;
  logic s_g_fd;
  logic s_a_fd;
  logic s_keep;
  logic g_t;
  logic g_a;
  logic g_keep;

  assign go = i_frame && !(t_late || g_late);
  assign s_low = i_reset_s || (i_raise_s && s_floor);
  assign g_low = i_reset_g || (i_raise_g && g_floor);

  assign s_t = go && ((sel_t && i_f_ge_d) || (sel_g && t_keeps_g) || (sel_a && t_keeps_a));
  assign s_t_fd = go && sel_t && !i_f_ge_d;
  assign s_g_fd = go && sel_g && !t_keeps_g;
  assign s_a_fd = go && sel_a && !t_keeps_a;
  assign s_keep = !go && !s_low;
  assign g_t = go && sel_t;
  assign g_a = go && sel_a;
  assign g_keep = !g_t && !g_a && !g_low;

  assign o_bet = ({W{s_t}} & t) | ({W{s_t_fd}} & t_fd) | ({W{s_g_fd}} & g_fd)
      | ({W{s_a_fd}} & i_a_fd) | ({W{s_low}} & i_floor_s) | ({W{s_keep}} & i_bet);
  assign o_get = ({W{g_t}} & t) | ({W{g_a}} & i_a) | ({W{g_low}} & i_floor_g)
      | ({W{g_keep}} & i_get);

endmodule
