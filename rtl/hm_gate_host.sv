// Direct host commands of the gate: list access in free bank cycles, the rest handed to the engine.
module hm_gate_host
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
    input logic i_clk,
    input logic i_rst_n,
    input cmd_t i_cmd,
    input logic i_cmd_direct,

    // Engine
    output logic                 o_engine_wait,
    output logic                 o_list_wait,     // list command waits for a bank
    input  logic                 i_engine_taken,
    input  cmd_rsp_t             i_engine_rsp,
    input  logic     [      1:0] i_engine_busy,
    input  logic     [GATES-1:0] i_oper_bank,
    input  logic     [GATES-1:0] i_admin_locked,

    // List banks, used when the engine leaves them free
    output logic [            1:0] o_list_re,
    output logic [            1:0] o_list_we,
    output logic [LIST_ADDR_W-1:0] o_list_addr,
    output logic [    ENTRY_W-1:0] o_list_wdata,
    input  logic [    ENTRY_W-1:0] i_list_rdata[2],

    output cmd_rsp_t o_rsp,
    output ecc_evt_t o_ecc
);
  /* verilator lint_on VARHIDDEN */

  localparam int unsigned ENTRY_CODE_W = ENTRY_W - ENTRY_DATA_W;
  localparam logic [INTERVAL_W-1:0] MIN_INTERVAL_NS = INTERVAL_W'(2_000);

  typedef enum logic [2:0] {
    HS_IDLE,
    HS_LIST,    // waiting for a free bank cycle
    HS_READ,    // list read in flight
    HS_ENGINE,  // served by the engine in the visit of its gate
    HS_DONE
  } host_state_e;

  host_state_e                  state_r;
  cmd_err_e                     err_r;
  logic        [           1:0] read_wait_r;
  logic                         bank_r;
  logic                         list_cmd;
  logic                         visit_cmd;
  logic                         index_ok;
  logic                         op_ok;
  cmd_err_e                     check_err;
  gate_entry_t                  wr_entry;
  logic        [GATE_IDX_W-1:0] list_gate;
  logic                         list_bank;
  logic                         issue;

  assign list_cmd = i_cmd.tbl inside {TBL_GATE_ADMIN, TBL_GATE_OPER};
  assign visit_cmd = i_cmd.tbl inside {TBL_GATE_CFG, TBL_GATE_ST};
  assign wr_entry = gate_entry_t'(i_cmd.wdata[ENTRY_DATA_W-1:0]);
  assign list_gate = GATE_IDX_W'(i_cmd.index / INDEX_W'(LIST_LEN));
  assign list_bank = (i_cmd.tbl == TBL_GATE_ADMIN) ? !i_oper_bank[list_gate]
                                                   : i_oper_bank[list_gate];

  // CHECKS
  always_comb begin
    index_ok = list_cmd ? (32'(i_cmd.index) < GATES * LIST_LEN) : (32'(i_cmd.index) < GATES);
    op_ok = 1'b0;
    unique case (i_cmd.tbl)
      TBL_GATE_ADMIN: op_ok = i_cmd.op inside {CMD_READ, CMD_WRITE};
      TBL_GATE_OPER: op_ok = i_cmd.op == CMD_READ;
      TBL_GATE_CFG: op_ok = i_cmd.op inside {CMD_READ, CMD_WRITE, CMD_CHANGE, CMD_CANCEL};
      TBL_GATE_ST: op_ok = i_cmd.op == CMD_READ;
      default: op_ok = 1'b0;
    endcase
    if (!(list_cmd || visit_cmd)) begin
      check_err = CERR_TABLE;
    end else if (!op_ok) begin
      check_err = CERR_OP;
    end else if (!index_ok) begin
      check_err = CERR_INDEX;
    end else if (list_cmd && (i_cmd.op == CMD_WRITE) && i_admin_locked[list_gate]) begin
      check_err = CERR_PENDING;
    end else if (list_cmd && (i_cmd.op == CMD_WRITE) && (wr_entry.interval < MIN_INTERVAL_NS)) begin
      check_err = CERR_RANGE;
    end else begin
      check_err = CERR_NONE;
    end
  end

  // SEQUENCE
  assign issue = (state_r == HS_LIST) && !i_engine_busy[list_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= HS_IDLE;
      err_r <= CERR_NONE;
      read_wait_r <= '0;
      bank_r <= 1'b0;
    end else begin
      unique case (state_r)
        HS_IDLE: begin
          if (i_cmd_direct) begin
            err_r <= check_err;
            if (check_err != CERR_NONE) begin
              state_r <= HS_DONE;
            end else if (list_cmd) begin
              state_r <= HS_LIST;
            end else begin
              state_r <= HS_ENGINE;
            end
          end
        end
        HS_LIST: begin
          if (issue) begin
            bank_r <= list_bank;
            read_wait_r <= 2'd2;
            state_r <= (i_cmd.op == CMD_WRITE) ? HS_DONE : HS_READ;
          end
        end
        HS_READ: begin
          read_wait_r <= read_wait_r - 1'b1;
          if (read_wait_r == 2'd0) begin
            state_r <= HS_IDLE;
          end
        end
        HS_ENGINE: begin
          if (i_engine_rsp.valid) begin
            state_r <= HS_IDLE;
          end
        end
        HS_DONE: begin
          state_r <= HS_IDLE;
        end
        default: begin
          state_r <= HS_IDLE;
        end
      endcase
    end
  end

  assign o_engine_wait = state_r == HS_ENGINE;
  assign o_list_wait   = state_r == HS_LIST;

  // LIST ACCESS
  logic [ENTRY_CODE_W-1:0] wr_code;

  hm_ecc_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_enc (
      .i_data(wr_entry),
      .o_code(wr_code)
  );

  always_comb begin
    o_list_re = '0;
    o_list_we = '0;
    if (issue) begin
      o_list_re[list_bank] = i_cmd.op == CMD_READ;
      o_list_we[list_bank] = i_cmd.op == CMD_WRITE;
    end
  end

  assign o_list_addr  = LIST_ADDR_W'(i_cmd.index);
  assign o_list_wdata = {wr_code ^ ENTRY_CODE_W'(i_cmd.inject), wr_entry};

  // READ DATA (decoded two cycles after the read, answered one later)
  gate_entry_t rd_entry;
  logic        rd_corr;
  logic        rd_uncorr;
  logic        rd_now;

  assign rd_now = (state_r == HS_READ) && (read_wait_r == 2'd1);

  hm_ecc_dec #(
      .DATA_W(ENTRY_DATA_W)
  ) u_dec (
      .i_data  (i_list_rdata[bank_r][ENTRY_DATA_W-1:0]),
      .i_code  (i_list_rdata[bank_r][ENTRY_DATA_W+:ENTRY_CODE_W]),
      .o_data  (rd_entry),
      .o_corr  (rd_corr),
      .o_uncorr(rd_uncorr)
  );

  cmd_rsp_t rsp_r;
  ecc_evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
      evt_r <= '0;
    end else begin
      rsp_r <= '0;
      evt_r <= '0;
      if (state_r == HS_DONE) begin
        rsp_r.valid <= 1'b1;
        rsp_r.err   <= err_r;
      end
      if (rd_now) begin
        rsp_r.valid <= 1'b1;
        rsp_r.rdata <= DATA_W'(rd_entry);
        if (rd_corr || rd_uncorr) begin
          evt_r.corr <= !rd_uncorr;
          evt_r.uncorr <= rd_uncorr;
          evt_r.tbl <= i_cmd.tbl;
          evt_r.index <= i_cmd.index;
        end
      end
    end
  end

  assign o_rsp = rsp_r | i_engine_rsp;
  assign o_ecc = evt_r;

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

  a_direct_when_idle :
  assert property (@(posedge i_clk) i_cmd_direct |-> (state_r == HS_IDLE));
  a_engine_rsp_expected :
  assert property (@(posedge i_clk)
    i_engine_rsp.valid |-> (state_r == HS_ENGINE));
  a_one_response :
  assert property (@(posedge i_clk) !(rsp_r.valid && i_engine_rsp.valid));
  a_engine_taken_once :
  assert property (@(posedge i_clk)
    i_engine_taken |-> (state_r == HS_ENGINE));
  a_cmd_stable :
  assert property (@(posedge i_clk)
    ((state_r != HS_IDLE) && !o_rsp.valid) |=> $stable(
      i_cmd
  ));
`endif

endmodule
