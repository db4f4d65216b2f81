// Refill products, bucket limits and frame charge of the meter step.
module hm_meter_mul
  import hm_pkg::*;
#(
    parameter int unsigned LIMIT_W  = BUCKET_W + 1,
    parameter int unsigned REFILL_W = LIMIT_W + 1,   // refills saturate at 2^(REFILL_W-1)
    parameter int unsigned CHARGE_W = 48
) (
    input logic i_clk,

    // Time step stage
    input logic        [ RATE_W-1:0] i_cir,
    input logic        [ RATE_W-1:0] i_eir,
    input logic        [BURST_W-1:0] i_cbs,
    input logic        [BURST_W-1:0] i_ebs,
    input logic signed [        7:0] i_overhead,
    input logic        [  LEN_W-1:0] i_length,

    // Stage after the time step
    input logic [ELAPSED_W-1:0] i_elapsed,

    // Three stages later
    output logic [REFILL_W-1:0] o_refill_c,
    output logic [REFILL_W-1:0] o_refill_e,
    output logic [ LIMIT_W-1:0] o_cbs_nb,
    output logic [ LIMIT_W-1:0] o_ebs_nb,
    output logic [CHARGE_W-1:0] o_charge
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned RATES = 2;
  localparam int unsigned PART_W = (ELAPSED_W + STAGES - 1) / STAGES;
  localparam int unsigned PP_W = RATE_W + PART_W;
  localparam int unsigned P_W = RATE_W + STAGES * PART_W;
  localparam int unsigned SAT_LOG2 = REFILL_W - 1;
  localparam int unsigned BYTES_W = LEN_W + 1;
  localparam logic [33:0] NB_PER_BYTE = 34'd8_000_000_000;

  // INPUT REGISTERS
  logic        [ RATE_W-1:0] rate_r     [RATES];
  logic        [BURST_W-1:0] cbs_r;
  logic        [BURST_W-1:0] ebs_r;
  logic signed [        7:0] overhead_r;
  logic        [  LEN_W-1:0] length_r;

  always_ff @(posedge i_clk) begin
    rate_r[0] <= i_cir;
    rate_r[1] <= i_eir;
    cbs_r <= i_cbs;
    ebs_r <= i_ebs;
    overhead_r <= i_overhead;
    length_r <= i_length;
  end

  // LIMITS AND CHARGE
  logic signed [   BYTES_W:0] bytes_signed;
  logic        [ BYTES_W-1:0] bytes;
  logic        [ LIMIT_W-1:0] cbs_nb_r     [STAGES];
  logic        [ LIMIT_W-1:0] ebs_nb_r     [STAGES];
  logic        [CHARGE_W-1:0] charge_r     [STAGES];

  assign bytes_signed = $signed({2'b00, length_r}) + (BYTES_W + 1)'(overhead_r);
  assign bytes = bytes_signed[BYTES_W] ? '0 : bytes_signed[BYTES_W-1:0];

  always_ff @(posedge i_clk) begin
    cbs_nb_r[0] <= LIMIT_W'(cbs_r) * LIMIT_W'(NB_PER_BYTE);
    ebs_nb_r[0] <= LIMIT_W'(ebs_r) * LIMIT_W'(NB_PER_BYTE);
    charge_r[0] <= CHARGE_W'(bytes) * CHARGE_W'(NB_PER_BYTE);
    for (int s = 1; s < STAGES; s++) begin
      cbs_nb_r[s] <= cbs_nb_r[s-1];
      ebs_nb_r[s] <= ebs_nb_r[s-1];
      charge_r[s] <= charge_r[s-1];
    end
  end

  assign o_cbs_nb = cbs_nb_r[STAGES-1];
  assign o_ebs_nb = ebs_nb_r[STAGES-1];
  assign o_charge = charge_r[STAGES-1];

  // RATE TIMES ELAPSED
  logic [STAGES*PART_W-1:0] elapsed_ext;

  assign elapsed_ext = (STAGES * PART_W)'(i_elapsed);

  for (genvar r = 0; r < RATES; r++) begin : g_rate
    logic [  PP_W-1:0] pp_r    [STAGES];
    logic [   P_W-1:0] row     [STAGES];
    logic [   P_W-1:0] sum_r;
    logic [   P_W-1:0] carry_r;
    logic [   P_W-1:0] prod;
    logic [SAT_LOG2:0] p_r;

    // Partial products of three elapsed-time slices
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < STAGES; k++) begin
        pp_r[k] <= PP_W'(rate_r[r]) * PP_W'(elapsed_ext[k*PART_W+:PART_W]);
      end
    end

    // Carry-save reduction
    always_comb begin
      for (int k = 0; k < STAGES; k++) begin
        row[k] = P_W'(pp_r[k]) << (k * PART_W);
      end
    end

    always_ff @(posedge i_clk) begin
      sum_r   <= row[0] ^ row[1] ^ row[2];
      carry_r <= ((row[0] & row[1]) | (row[0] & row[2]) | (row[1] & row[2])) << 1;
    end

    // Final add and saturation
    assign prod = sum_r + carry_r;

    always_ff @(posedge i_clk) begin
      p_r <= (|prod[P_W-1:SAT_LOG2]) ? (SAT_LOG2 + 1)'(1) << SAT_LOG2 : (SAT_LOG2 + 1)'(prod);
    end
  end

  assign o_refill_c = g_rate[0].p_r;
  assign o_refill_e = g_rate[1].p_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_three_slices : assert (STAGES == 3 && STAGES * PART_W >= ELAPSED_W);
    a_room : assert (P_W > SAT_LOG2);
  end
`endif

endmodule
