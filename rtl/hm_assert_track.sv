// Host command followed through a unit's pipeline for its assertions.
module hm_assert_track #(
    parameter int unsigned DEPTH = 2  // cycles from the command to its response
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_command,
    output logic o_response_due
);

  logic command_r[1:DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= DEPTH; s++) begin
        command_r[s] <= 1'b0;
      end
    end else begin
      command_r[1] <= i_command;
      for (int s = 2; s <= DEPTH; s++) begin
        command_r[s] <= command_r[s-1];
      end
    end
  end

  assign o_response_due = command_r[DEPTH];

endmodule
