// One-bit event of a unit's pipeline, delayed for its assertions.
module hm_assert_track #(
    parameter int unsigned DEPTH = 2  // cycles of delay
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_event,
    output logic o_delayed
);

  logic event_r[1:DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= DEPTH; s++) begin
        event_r[s] <= 1'b0;
      end
    end else begin
      event_r[1] <= i_event;
      for (int s = 2; s <= DEPTH; s++) begin
        event_r[s] <= event_r[s-1];
      end
    end
  end

  assign o_delayed = event_r[DEPTH];

endmodule
