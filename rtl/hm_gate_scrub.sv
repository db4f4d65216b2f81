// Background scrub of the gate list banks in cycles the engine and host leave free.
module hm_gate_scrub
  import hm_pkg::*;
#(
    parameter int unsigned GATES = NUM_GATES,
    // The parameter keeps the package constant's name, as the top level uses it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LIST_LEN = hm_pkg::LIST_LEN,
    localparam int unsigned GATE_IDX_W = (GATES > 1) ? $clog2(GATES) : 1,
    localparam int unsigned ENTRY_IDX_W = (LIST_LEN > 1) ? $clog2(LIST_LEN) : 1,
    localparam int unsigned LIST_ADDR_W = GATE_IDX_W + ENTRY_IDX_W,
    localparam int unsigned ENTRY_DATA_W = $bits(gate_entry_t),
    localparam int unsigned ENTRY_W = ENTRY_DATA_W + ecc_code_w(ENTRY_DATA_W)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_init_done,
    input  logic     [            1:0] i_busy,           // bank used by init, engine or host
    input  logic     [            1:0] i_write,          // ... and written
    input  logic     [LIST_ADDR_W-1:0] i_write_addr[2],
    input  logic     [      GATES-1:0] i_oper_bank,
    input  logic                       i_evt_busy,       // host event in this cycle
    output logic     [            1:0] o_re,
    output logic     [            1:0] o_we,
    output logic     [LIST_ADDR_W-1:0] o_addr,
    output logic     [    ENTRY_W-1:0] o_wdata,
    input  logic     [    ENTRY_W-1:0] i_rdata     [2],
    output ecc_evt_t                   o_ecc
);
  /* verilator lint_on VARHIDDEN */

  localparam int unsigned ENTRY_CODE_W = ENTRY_W - ENTRY_DATA_W;
  localparam int unsigned LIST_ROWS = GATES * LIST_LEN;

  typedef enum logic [2:0] {
    SC_READ  = 3'd0,  // wait for a free cycle, then read
    SC_WAIT  = 3'd1,  // read in flight
    SC_DATA  = 3'd2,  // row out of the RAM
    SC_FIX   = 3'd3,  // corrected row waits for a free cycle
    SC_EVENT = 3'd4   // event waits for the host's event to pass
  } scrub_state_e;

  scrub_state_e                    state_r;
  scrub_state_e                    state_nxt;
  logic                            bank_r;
  logic                            bank_nxt;
  logic         [ LIST_ADDR_W-1:0] row_r;
  logic         [ LIST_ADDR_W-1:0] row_nxt;
  logic                            dirty_r;
  logic                            dirty_nxt;
  logic                            row_written;
  logic                            advance;
  gate_entry_t                     dec_entry;
  logic                            dec_corr;
  logic                            dec_uncorr;
  gate_entry_t                     fix_entry_r;
  logic         [ENTRY_CODE_W-1:0] fix_code;
  ecc_evt_t                        evt_r;
  ecc_evt_t                        evt_nxt;

  // ROW WRITES BY OTHERS
  assign row_written = i_write[bank_r] && (i_write_addr[bank_r] == row_r);

  // DECODE
  hm_ecc_dec #(
      .DATA_W(ENTRY_DATA_W)
  ) u_dec (
      .i_data  (i_rdata[bank_r][ENTRY_DATA_W-1:0]),
      .i_code  (i_rdata[bank_r][ENTRY_DATA_W+:ENTRY_CODE_W]),
      .o_data  (dec_entry),
      .o_corr  (dec_corr),
      .o_uncorr(dec_uncorr)
  );

  hm_ecc_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_enc (
      .i_data(fix_entry_r),
      .o_code(fix_code)
  );

  // SEQUENCE
  // Both banks of a row are visited before the next row.
  always_comb begin
    state_nxt = state_r;
    dirty_nxt = dirty_r || row_written;
    advance = 1'b0;
    evt_nxt = evt_r;
    o_re = '0;
    o_we = '0;
    case (state_r)
      SC_READ: begin
        if (i_init_done && !i_busy[bank_r]) begin
          o_re[bank_r] = 1'b1;
          dirty_nxt = 1'b0;
          state_nxt = SC_WAIT;
        end
      end
      SC_WAIT: begin
        state_nxt = SC_DATA;
      end
      SC_DATA: begin
        evt_nxt = '0;
        if (dec_corr || dec_uncorr) begin
          evt_nxt.corr = dec_corr;
          evt_nxt.uncorr = dec_uncorr;
          evt_nxt.tbl = i_oper_bank[row_r[LIST_ADDR_W-1:ENTRY_IDX_W]] == bank_r
              ? TBL_GATE_OPER : TBL_GATE_ADMIN;
          evt_nxt.index = INDEX_W'(row_r);
        end
        if (dec_corr && !dirty_nxt) begin
          state_nxt = SC_FIX;
        end else begin
          state_nxt = SC_EVENT;
        end
      end
      SC_FIX: begin
        if (row_written) begin
          state_nxt = SC_EVENT;
        end else if (!i_busy[bank_r]) begin
          o_we[bank_r] = 1'b1;
          state_nxt = SC_EVENT;
        end
      end
      SC_EVENT: begin
        if (!(evt_r.corr || evt_r.uncorr) || !i_evt_busy) begin
          evt_nxt   = '0;
          advance   = 1'b1;
          state_nxt = SC_READ;
        end
      end
      default: begin
        state_nxt = SC_READ;
      end
    endcase
  end

  always_comb begin
    bank_nxt = bank_r;
    row_nxt  = row_r;
    if (advance) begin
      bank_nxt = !bank_r;
      if (bank_r) begin
        row_nxt = (32'(row_r) == LIST_ROWS - 1) ? '0 : row_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SC_READ;
      bank_r  <= 1'b0;
      row_r   <= '0;
      dirty_r <= 1'b0;
      evt_r   <= '0;
    end else begin
      state_r <= state_nxt;
      bank_r  <= bank_nxt;
      row_r   <= row_nxt;
      dirty_r <= dirty_nxt;
      evt_r   <= evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SC_DATA) begin
      fix_entry_r <= dec_entry;
    end
  end

  // PORTS
  assign o_addr  = row_r;
  assign o_wdata = {fix_code, fix_entry_r};

  // The event leaves in the cycle the host reports nothing
  always_comb begin
    o_ecc = '0;
    if ((state_r == SC_EVENT) && !i_evt_busy) begin
      o_ecc = evt_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every concurrent assertion here is off while the reset is low and in the
  // cycle after it, see doc/verification.rst (Assertions and reset)
  logic assert_off;

  hm_assert_off u_assert_off (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_off  (assert_off)
  );

  default disable iff ($sampled(assert_off));

  a_free_bank :
  assert property (@(posedge i_clk) ((o_re | o_we) & i_busy) == 2'b00);
  a_one_access :
  assert property (@(posedge i_clk) $onehot0({o_re, o_we}));
  a_write_back_clean :
  assert property (@(posedge i_clk)
    (o_we != 2'b00) |-> !(dirty_r || row_written));
  a_event_kind :
  assert property (@(posedge i_clk) !(o_ecc.corr && o_ecc.uncorr));
`endif

endmodule
