// TWO SIZES OF THE UNIT
// The size a test does not use is held in reset, and its clock stops once
// the first reset is over, so it costs no simulation time.
bit   full_size;
bit   spare_clock_on;
logic clk_small;
logic clk_full;
logic rst_small_n;
logic rst_full_n;

assign clk_small = clk & (!full_size || spare_clock_on);
assign clk_full = clk & (full_size || spare_clock_on);
assign rst_small_n = rst_n && !full_size;
assign rst_full_n = rst_n && full_size;
