// Ring of the ten latest boundaries of every gate, appended by the engine and read by the pipeline.
module hm_gate_window
  import hm_pkg::*;
  import hm_gate_pkg::*;
#(
    parameter int unsigned GATES = NUM_GATES,
    localparam int unsigned GATE_IDX_W = (GATES > 1) ? $clog2(GATES) : 1,
    localparam int unsigned SLOTS = WIN_SLOTS,
    localparam int unsigned SLOT_IDX_W = WIN_SLOT_IDX_W,
    localparam int unsigned STATE_W = 7
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_busy,
    input logic [INDEX_W-1:0] i_init_idx,

    // Engine append
    input  logic                  i_push,
    input  logic                  i_push_flush,
    input  logic [GATE_IDX_W-1:0] i_push_gate,
    input  logic [    TIME_W-1:0] i_push_time,
    input  logic [   STATE_W-1:0] i_push_state,
    input  logic [   OCTET_W-1:0] i_push_octet_max,
    input  logic [   STATE_W-1:0] i_push_before,
    input  logic [    TIME_W-1:0] i_fill_time,       // every other slot of a flush
    input  logic [   STATE_W-1:0] i_fill_state,
    input  logic [   OCTET_W-1:0] i_fill_octet_max,
    input  logic [   STATE_W-1:0] i_fill_before,
    output logic [SLOT_IDX_W-1:0] o_push_slot,

    // Pipeline read, row out three cycles after i_read
    input  logic                  i_read,
    input  logic [GATE_IDX_W-1:0] i_read_gate,
    output logic [    TIME_W-1:0] o_time     [SLOTS],
    output logic [   STATE_W-1:0] o_state    [SLOTS],
    output logic [   OCTET_W-1:0] o_octet_max[SLOTS],
    output logic [   STATE_W-1:0] o_before   [SLOTS],
    output logic [SLOT_IDX_W-1:0] o_oldest,
    output logic                  o_corr,
    output logic                  o_uncorr,

    // Scrub read of one slot, in a cycle without a pipeline read
    input  logic                      i_scrub,
    input  logic     [GATE_IDX_W-1:0] i_scrub_gate,
    input  logic     [SLOT_IDX_W-1:0] i_scrub_slot,
    output ecc_rep_t                  o_ecc,

    // Rows with an uncorrectable slot, until the engine flushes them
    output logic [GATES-1:0] o_bad
);

  // SLOT LAYOUT
  typedef struct packed {
    logic [TIME_W-1:0]  time_ns;
    logic [STATE_W-1:0] state;
    logic [OCTET_W-1:0] octet_max;
    logic [STATE_W-1:0] prior;
  } slot_t;

  localparam int unsigned SLOT_DATA_W = $bits(slot_t);
  localparam int unsigned SLOT_CODE_W = ecc_code_w(SLOT_DATA_W);
  localparam int unsigned SLOT_W = SLOT_DATA_W + SLOT_CODE_W;
  localparam int unsigned ROW_W = SLOTS * SLOT_W;

  // WRITE POINTERS
  logic [SLOT_IDX_W-1:0] ptr_r[GATES];
  logic [SLOT_IDX_W-1:0] ptr_read;
  logic [SLOT_IDX_W-1:0] ptr_after;
  logic [SLOT_IDX_W-1:0] oldest_r[1:3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < GATES; g++) begin
        ptr_r[g] <= '0;
      end
    end else if (i_push) begin
      ptr_r[i_push_gate] <= slot_after(ptr_r[i_push_gate]);
    end
  end

  assign o_push_slot = ptr_r[i_push_gate];

  // The RAM forwards a same-cycle write to the read, so the pointer must
  // move with it.
  assign ptr_after = slot_after(ptr_r[i_read_gate]);
  assign ptr_read = (i_push && (i_push_gate == i_read_gate)) ? ptr_after : ptr_r[i_read_gate];

  always_ff @(posedge i_clk) begin
    oldest_r[1] <= ptr_read;
    oldest_r[2] <= oldest_r[1];
    oldest_r[3] <= oldest_r[2];
  end

  assign o_oldest = oldest_r[3];

  // RAM
  slot_t                   push_slot;
  logic  [SLOT_CODE_W-1:0] push_code;
  slot_t                   fill_slot;
  logic  [SLOT_CODE_W-1:0] fill_code;
  slot_t                   fix_slot;
  logic  [SLOT_CODE_W-1:0] fix_code;
  logic                    fix_we;
  logic  [ GATE_IDX_W-1:0] fix_gate;
  logic  [ SLOT_IDX_W-1:0] fix_index;
  logic                    ram_re;
  logic  [ GATE_IDX_W-1:0] ram_raddr;
  logic                    ram_we;
  logic  [ GATE_IDX_W-1:0] ram_waddr;
  logic  [      ROW_W-1:0] ram_wdata;
  logic  [      ROW_W-1:0] ram_wmask;
  logic  [      ROW_W-1:0] ram_array;
  logic  [      ROW_W-1:0] ram_rdata;

  always_comb begin
    push_slot.time_ns = i_push_time;
    push_slot.state = i_push_state;
    push_slot.octet_max = i_push_octet_max;
    push_slot.prior = i_push_before;
    fill_slot.time_ns = i_fill_time;
    fill_slot.state = i_fill_state;
    fill_slot.octet_max = i_fill_octet_max;
    fill_slot.prior = i_fill_before;
  end

  hm_ecc_enc #(
      .DATA_W(SLOT_DATA_W)
  ) u_enc (
      .i_data(push_slot),
      .o_code(push_code)
  );

  hm_ecc_enc #(
      .DATA_W(SLOT_DATA_W)
  ) u_fill_enc (
      .i_data(fill_slot),
      .o_code(fill_code)
  );

  hm_ecc_enc #(
      .DATA_W(SLOT_DATA_W)
  ) u_fix_enc (
      .i_data(fix_slot),
      .o_code(fix_code)
  );

  // A write holds one value for one slot and, when it writes the whole row,
  // one other value for every other slot. A flush writes the fill beside the
  // pushed slot. The RAM write and the forwarding below both come from it.
  typedef struct packed {
    logic                  row;
    logic [SLOT_IDX_W-1:0] slot;
    logic [SLOT_W-1:0]     first;
    logic [SLOT_W-1:0]     other;
  } write_t;

  write_t wr;

  // An all-zero row has an all-zero code, so init writes plain zeros.
  always_comb begin
    if (i_init_busy) begin
      ram_we = 32'(i_init_idx) < GATES;
      ram_waddr = GATE_IDX_W'(i_init_idx);
      wr.row = 1'b1;
      wr.slot = '0;
      wr.first = '0;
      wr.other = '0;
    end else if (i_push) begin
      ram_we = 1'b1;
      ram_waddr = i_push_gate;
      wr.row = i_push_flush;
      wr.slot = o_push_slot;
      wr.first = {push_code, push_slot};
      wr.other = {fill_code, fill_slot};
    end else begin
      ram_we = fix_we;
      ram_waddr = fix_gate;
      wr.row = 1'b0;
      wr.slot = fix_index;
      wr.first = {fix_code, fix_slot};
      wr.other = {fix_code, fix_slot};
    end
  end

  assign ram_wmask = wr.row ? '1 : ROW_W'({SLOT_W{1'b1}}) << (SLOT_W * wr.slot);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ram_wdata[s*SLOT_W+:SLOT_W] = (wr.slot == SLOT_IDX_W'(s)) ? wr.first : wr.other;
    end
  end

  assign ram_re = i_read || i_scrub;
  assign ram_raddr = i_read ? i_read_gate : i_scrub_gate;

  hm_ram_2p #(
      .DEPTH  (GATES),
      .WIDTH  (ROW_W),
      .FORWARD(1'b0)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_array),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask)
  );

  // WRITE FORWARDING
  // A write in the cycle of a read is merged into the read's row here, not
  // in the RAM wrapper, which would carry a whole row.
  typedef struct packed {
    logic   hit;
    write_t wr;
  } fwd_t;

  fwd_t fwd;
  fwd_t fwd_r[1:2];

  assign fwd.hit = ram_we && (ram_waddr == ram_raddr);
  assign fwd.wr  = wr;

  always_ff @(posedge i_clk) begin
    if (ram_re) begin
      fwd_r[1] <= fwd;
    end
    fwd_r[2] <= fwd_r[1];
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ram_rdata[s*SLOT_W+:SLOT_W] = ram_array[s*SLOT_W+:SLOT_W];
      if (fwd_r[2].hit && (fwd_r[2].wr.row || (fwd_r[2].wr.slot == SLOT_IDX_W'(s)))) begin
        ram_rdata[s*SLOT_W+:SLOT_W] = (fwd_r[2].wr.slot == SLOT_IDX_W'(s)) ? fwd_r[2].wr.first
                                                                           : fwd_r[2].wr.other;
      end
    end
  end

  // DECODE
  slot_t [SLOTS-1:0] dec_slot;
  logic  [SLOTS-1:0] dec_corr;
  logic  [SLOTS-1:0] dec_uncorr;
  logic              valid_r    [1:2];

  for (genvar s = 0; s < SLOTS; s++) begin : g_dec
    hm_ecc_dec #(
        .DATA_W(SLOT_DATA_W)
    ) u_dec (
        .i_data  (ram_rdata[s*SLOT_W+:SLOT_DATA_W]),
        .i_code  (ram_rdata[s*SLOT_W+SLOT_DATA_W+:SLOT_CODE_W]),
        .o_data  (dec_slot[s]),
        .o_corr  (dec_corr[s]),
        .o_uncorr(dec_uncorr[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[1] <= 1'b0;
      valid_r[2] <= 1'b0;
      o_corr <= 1'b0;
      o_uncorr <= 1'b0;
    end else begin
      valid_r[1] <= i_read;
      valid_r[2] <= valid_r[1];
      o_corr <= valid_r[2] && (dec_corr != '0) && (dec_uncorr == '0);
      o_uncorr <= valid_r[2] && (dec_uncorr != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      o_time[s] <= dec_slot[s].time_ns;
      o_state[s] <= dec_slot[s].state;
      o_octet_max[s] <= dec_slot[s].octet_max;
      o_before[s] <= dec_slot[s].prior;
    end
  end

  // SCRUB
  logic                      scrub_r       [  1:3];
  logic     [GATE_IDX_W-1:0] scrub_gate_r  [  1:3];
  logic     [SLOT_IDX_W-1:0] scrub_slot_r  [  1:3];
  logic     [     SLOTS-1:0] slot_corr_r;
  logic     [     SLOTS-1:0] slot_uncorr_r;
  slot_t                     read_slot     [SLOTS];
  ecc_rep_t                  scrub_ecc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= 3; k++) begin
        scrub_r[k] <= 1'b0;
      end
    end else begin
      scrub_r[1] <= i_scrub && !i_read;
      scrub_r[2] <= scrub_r[1];
      scrub_r[3] <= scrub_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    scrub_gate_r[1] <= i_scrub_gate;
    scrub_slot_r[1] <= i_scrub_slot;
    for (int k = 2; k <= 3; k++) begin
      scrub_gate_r[k] <= scrub_gate_r[k-1];
      scrub_slot_r[k] <= scrub_slot_r[k-1];
    end
    slot_corr_r   <= dec_corr;
    slot_uncorr_r <= dec_uncorr;
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      read_slot[s].time_ns = o_time[s];
      read_slot[s].state = o_state[s];
      read_slot[s].octet_max = o_octet_max[s];
      read_slot[s].prior = o_before[s];
    end
  end

  hm_gate_slot_scrub #(
      .GATES (GATES),
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_DATA_W),
      .LAG   (3),
      .TBL   (TBL_GATE_WIN)
  ) u_scrub (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_check      (scrub_r[3]),
      .i_gate       (scrub_gate_r[3]),
      .i_slot       (scrub_slot_r[3]),
      .i_data       (read_slot),
      .i_corr       (slot_corr_r),
      .i_uncorr     (slot_uncorr_r),
      .i_port_busy  (i_init_busy || i_push),
      .i_owner_write(i_push),
      .i_owner_row  (i_push_flush),
      .i_owner_gate (i_push_gate),
      .i_owner_slot (o_push_slot),
      .o_we         (fix_we),
      .o_gate       (fix_gate),
      .o_slot       (fix_index),
      .o_data       (fix_slot),
      .o_ecc        (scrub_ecc)
  );

  // UNCORRECTABLE ROWS
  // A row with an uncorrectable slot is flagged by the first frame or scrub
  // read that finds it and reported only then. The engine restarts the gate
  // and its flush rewrites the row and clears the flag. A read made before
  // the flush but checked after it is stale and is ignored, or it would
  // flag the clean row again.
  logic     [GATE_IDX_W-1:0] read_gate_r  [1:3];
  logic                      read_stale_r [2:3];
  logic                      check_stale_r[2:3];
  logic                      flush;
  logic                      frame_bad;
  logic                      scrub_bad;
  logic                      frame_new;
  logic                      scrub_new;
  logic     [     GATES-1:0] bad_r;
  ecc_evt_t                  bad_evt_r;
  ecc_rep_t                  bad_rep;
  logic                      bad_two_r;
  logic                      scrub_uncorr;

  // The slot index has spare codes above SLOTS - 1, which read zero
  always_comb begin
    scrub_uncorr = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      scrub_uncorr = scrub_uncorr | (slot_uncorr_r[s] && (scrub_slot_r[3] == SLOT_IDX_W'(s)));
    end
  end

  assign flush = i_push && i_push_flush;

  always_ff @(posedge i_clk) begin
    read_gate_r[1]   <= i_read_gate;
    read_gate_r[2]   <= read_gate_r[1];
    read_gate_r[3]   <= read_gate_r[2];
    read_stale_r[2]  <= flush && (i_push_gate == read_gate_r[1]);
    read_stale_r[3]  <= read_stale_r[2] || (flush && (i_push_gate == read_gate_r[2]));
    check_stale_r[2] <= flush && (i_push_gate == scrub_gate_r[1]);
    check_stale_r[3] <= check_stale_r[2] || (flush && (i_push_gate == scrub_gate_r[2]));
  end

  assign frame_bad = o_uncorr && !read_stale_r[3] && !(flush && (i_push_gate == read_gate_r[3]));
  assign scrub_bad = scrub_r[3] && scrub_uncorr && !check_stale_r[3]
      && !(flush && (i_push_gate == scrub_gate_r[3]));
  assign frame_new = frame_bad && !bad_r[read_gate_r[3]];
  assign scrub_new = scrub_bad && !bad_r[scrub_gate_r[3]]
      && !(frame_new && (read_gate_r[3] == scrub_gate_r[3]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= '0;
      bad_evt_r <= '0;
      bad_two_r <= 1'b0;
    end else begin
      if (flush) begin
        bad_r[i_push_gate] <= 1'b0;
      end
      if (frame_bad) begin
        bad_r[read_gate_r[3]] <= 1'b1;
      end
      if (scrub_bad) begin
        bad_r[scrub_gate_r[3]] <= 1'b1;
      end
      bad_evt_r <= '0;
      bad_two_r <= frame_new && scrub_new;
      if (frame_new || scrub_new) begin
        bad_evt_r.uncorr <= 1'b1;
        bad_evt_r.tbl <= TBL_GATE_WIN;
        bad_evt_r.index <= INDEX_W'(frame_new ? read_gate_r[3] : scrub_gate_r[3]);
      end
    end
  end

  assign o_bad = bad_r;

  always_comb begin
    bad_rep = ecc_rep_of(bad_evt_r);
    bad_rep.uncorr = ECC_COUNT_W'(bad_evt_r.uncorr) + ECC_COUNT_W'(bad_two_r);
  end

  hm_ecc_join u_ecc_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt_a(bad_rep),
      .i_evt_b(scrub_ecc),
      .o_evt  (o_ecc)
  );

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

  a_no_push_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !i_push);
  // Init runs one cycle late here, so a read can meet its last cycle. The
  // row is then written already or forwarded from the same cycle's write.
  a_no_read_ahead_of_init :
  assert property (@(posedge i_clk)
    (i_init_busy && i_read) |-> (32'(i_read_gate) <= 32'(i_init_idx)));
  a_pointer_range :
  assert property (@(posedge i_clk)
    (i_push || i_read) |-> ((32'(o_push_slot) < SLOTS) && (32'(ptr_read) < SLOTS)));
  a_push_gate_range :
  assert property (@(posedge i_clk) i_push |-> (32'(i_push_gate) < GATES));
  a_scrub_without_read :
  assert property (@(posedge i_clk) i_scrub |-> !i_read);
  a_no_scrub_in_init :
  assert property (@(posedge i_clk) i_init_busy |-> !i_scrub);
  a_flush_clears :
  assert property (@(posedge i_clk) flush |=> !bad_r[$past(i_push_gate)]);
  a_scrub_write_alone :
  assert property (@(posedge i_clk) fix_we |-> !(i_push || i_init_busy));
  // Every slot as the engine and init last wrote it. A scrub write-back
  // restores exactly that, also after a flush of the row.
  slot_t shadow_r[GATES][SLOTS];

  always_ff @(posedge i_clk) begin
    if (i_init_busy && (32'(i_init_idx) < GATES)) begin
      for (int s = 0; s < SLOTS; s++) begin
        shadow_r[GATE_IDX_W'(i_init_idx)][s] <= '0;
      end
    end else if (i_push) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (o_push_slot == SLOT_IDX_W'(s)) begin
          shadow_r[i_push_gate][s] <= push_slot;
        end else if (i_push_flush) begin
          shadow_r[i_push_gate][s] <= fill_slot;
        end
      end
    end
  end

  a_scrub_restores_slot :
  assert property (@(posedge i_clk)
    (fix_we && (32'(fix_index) < SLOTS)) |-> (fix_slot == shadow_r[fix_gate][fix_index]));
`endif

endmodule
