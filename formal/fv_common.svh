`ifndef FV_COMMON_SVH
`define FV_COMMON_SVH

// RESET AT START
// The first cycle (first_r) is a reset by assumption, and the reset input
// is free after it.
`define FV_RESET_AT_START(RESET_N) \
  logic first_r = 1'b1; \
  always_ff @(posedge i_clk) begin \
    first_r <= 1'b0; \
  end \
  always_comb begin \
    if (first_r) begin \
      assume (!(RESET_N)); \
    end \
  end

// RESET BY CONSTRUCTION
// In the proofs RST_N is low in the first cycle whatever RESET_N is, so that
// the solvers see one start state for the unit and its reference. In
// simulation RST_N is the reset input.
`ifdef FORMAL
`define FV_RESET_FIRST(RST_N, RESET_N) \
  logic first_r = 1'b1; \
  always_ff @(posedge i_clk) begin \
    first_r <= 1'b0; \
  end \
  assign RST_N = (RESET_N) && !first_r;
`else
`define FV_RESET_FIRST(RST_N, RESET_N) \
  assign RST_N = i_rst_n;
`endif

// CYCLES SINCE RESET
// since_r saturates at 63
`define FV_SINCE_RESET \
  logic [5:0] since_r; \
  always_ff @(posedge i_clk) begin \
    if (!rst_n) since_r <= '0; \
    else if (since_r != '1) since_r <= since_r + 1'b1; \
  end

// OP ISSUE
// Initialization of NUM_ROWS rows (u_init, init_busy, init_idx, init_done)
// and the op (op) that the free input i_op gives. No op is issued during
// initialization, and a host command waits while another is younger than
// LAST cycles (age_host_r, host_busy).
`define FV_OP_ISSUE(NUM_ROWS, LAST) \
  logic               init_busy; \
  logic [INDEX_W-1:0] init_idx; \
  logic               init_done; \
  logic               host_busy; \
  logic               issue; \
  op_t                op; \
  logic               age_host_r[1:LAST]; \
  hm_init #( \
      .ROWS(NUM_ROWS) \
  ) u_init ( \
      .i_clk  (i_clk), \
      .i_rst_n(rst_n), \
      .o_busy (init_busy), \
      .o_idx  (init_idx), \
      .o_done (init_done) \
  ); \
  assign issue = i_valid && !init_busy && !((i_op.kind == OP_HOST) && host_busy); \
  always_comb begin \
    op = i_op; \
    op.valid = issue; \
  end \
  always_ff @(posedge i_clk) begin \
    if (!rst_n) begin \
      for (int a = 1; a <= LAST; a++) age_host_r[a] <= 1'b0; \
    end else begin \
      age_host_r[1] <= issue && (i_op.kind == OP_HOST); \
      for (int a = 2; a <= LAST; a++) age_host_r[a] <= age_host_r[a-1]; \
    end \
  end \
  always_comb begin \
    host_busy = 1'b0; \
    for (int a = 1; a <= LAST; a++) host_busy |= age_host_r[a]; \
  end

// HOST COMMAND IN FLIGHT
// A command is loaded from i_cmd while none is in flight and issued with
// host_issue. It is held until its response, or until the cycle NO_RSP_WAIT
// after its issue if no response is due. The state comes first, because the
// issue terms read it.
`define FV_HOST_CMD_STATE \
  cmd_t       cmd_r; \
  logic       cmd_loaded_r; \
  logic       cmd_busy_r; \
  logic [5:0] cmd_age_r; \
  logic       rsp_due_r; \
  logic       rsp_none_r; \
  cmd_err_e   rsp_err_r;

`define FV_HOST_CMD_TRACK(RSP_DUE, RSP_ERR, NO_RSP_WAIT) \
  always_ff @(posedge i_clk) begin \
    if (!rst_n) begin \
      cmd_r <= '0; \
      cmd_loaded_r <= 1'b0; \
      cmd_busy_r <= 1'b0; \
      cmd_age_r <= '0; \
      rsp_due_r <= 1'b0; \
      rsp_none_r <= 1'b0; \
      rsp_err_r <= CERR_NONE; \
    end else begin \
      if (!cmd_loaded_r && !cmd_busy_r && i_cmd_load) begin \
        cmd_r <= i_cmd; \
        cmd_loaded_r <= 1'b1; \
      end \
      if (host_issue) begin \
        cmd_loaded_r <= 1'b0; \
        cmd_busy_r <= 1'b1; \
        cmd_age_r <= '0; \
        rsp_due_r <= RSP_DUE; \
        rsp_none_r <= !(RSP_DUE); \
        rsp_err_r <= RSP_ERR; \
      end else if (cmd_busy_r) begin \
        cmd_age_r <= cmd_age_r + 1'b1; \
        if (rsp.valid || (rsp_none_r && cmd_age_r == 6'(NO_RSP_WAIT))) begin \
          cmd_busy_r <= 1'b0; \
          rsp_due_r <= 1'b0; \
          rsp_none_r <= 1'b0; \
          cmd_r <= '0; \
        end \
      end \
    end \
  end

`endif
