module tb_hm_ram;

  parameter longint unsigned MAX_CYCLES = 400_000;
  parameter int unsigned RANDOM_CYCLES = 20_000;

  // SHAPES
  // Every hm_ram_1p and hm_ram_2p shape of the full-size hm_psfp. The
  // testbench must gain a row when a unit adds a new shape.
  // verilog_format: off
  localparam int unsigned NUM_1P = 6;
  localparam int unsigned DEPTH_1P[NUM_1P] = '{1024, 1024, 2048, 4096, 4096, 8192};
  localparam int unsigned WIDTH_1P[NUM_1P] = '{144, 41, 232, 128, 16, 77};

  localparam int unsigned NUM_2P = 10;
  localparam int unsigned DEPTH_2P[NUM_2P] = '{
    1024, 1024, 1024, 1024, 1024, 1024, 128, 128, 128, 128
  };
  localparam int unsigned WIDTH_2P[NUM_2P] = '{
    144, 153, 187, 189, 298, 394, 1180, 304, 390, 494
  };
  // verilog_format: on

  localparam int unsigned MAX_W = 1180;
  localparam int unsigned MAX_DEPTH = 8192;
  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned HOT_ROWS = 4;

  typedef enum int {
    PH_IDLE,
    PH_FILL,
    PH_SCAN_UP,
    PH_SCAN_DOWN,
    PH_RANDOM,
    PH_END
  } phase_e;

  typedef logic [MAX_W-1:0] word_t;

  // A read in flight or shown on the output, with the bits the testbench wrote
  typedef struct {
    bit valid;
    int unsigned addr;
    word_t data;
    word_t known;
  } read_t;

  // CLOCK AND STATE
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  phase_e phase;

  `include "tb_unit_report.svh"

  int unsigned random_cycles;

  // Traffic mix of the random phase, in percent
  int unsigned mix_idle;  // idle cycles of a one-port RAM
  int unsigned mix_read;  // reads among the one-port accesses, and read rate of a two-port RAM
  int unsigned mix_write;  // write rate of a two-port RAM
  int unsigned mix_same;  // read of the written row when a two-port RAM does both
  int unsigned mix_hot;  // addresses from a small set of rows
  int unsigned mix_gap;  // start of a run of 1 to 16 idle cycles

  // CHECKS
  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  // Only bits that the testbench wrote are compared, because arrays are
  // never initialized.
  function automatic void compare(string name, int unsigned addr, word_t got, word_t expected,
                                  word_t known);
    check((got & known) === (expected & known), $sformatf(
          "%s row %0d: read %h, expected %h on bits %h", name, addr, got, expected, known));
  endfunction

  function automatic void require(string name, int unsigned count, string what);
    check(count > 0, $sformatf("%s: case not reached: %s", name, what));
  endfunction

  // The output holds the data of the last read until the next read's data
  // shows. It is compared on every cycle out of reset, and then the reads in
  // flight move one stage on.
  function automatic void check_output(
      string name, int unsigned width, word_t rdata, ref read_t pipe[2], ref read_t shown,
      ref int unsigned shown_age, ref int unsigned full_checks, ref int unsigned held);
    if (pipe[1].valid) begin
      shown = pipe[1];
      shown_age = 0;
    end else begin
      shown_age++;
    end
    if (shown.valid && rst_n) begin
      compare(name, shown.addr, rdata, shown.data, shown.known);
      if (full_mask(shown.known, width)) full_checks++;
      if (shown_age >= 2) held++;
    end
    pipe[1] = pipe[0];
  endfunction

  // STIMULUS HELPERS
  function automatic word_t all_ones(int unsigned width);
    return ~word_t'(0) >> (MAX_W - width);
  endfunction

  function automatic word_t random_bits(int unsigned width);
    logic [MAX_W+31:0] value;
    value = '0;
    for (int unsigned k = 0; k < width; k += 32) value[k+:32] = $urandom;
    return word_t'(value) & all_ones(width);
  endfunction

  // All ones, none, random bits or one random field of bits
  function automatic word_t random_mask(int unsigned width);
    int unsigned roll;
    int unsigned low;
    int unsigned len;
    roll = $urandom_range(99);
    if (roll < 35) return all_ones(width);
    if (roll < 40) return '0;
    if (roll < 70) return random_bits(width);
    low = $urandom_range(width - 1);
    len = $urandom_range(width - low, 1);
    return all_ones(len) << low;
  endfunction

  function automatic bit full_mask(word_t mask, int unsigned width);
    return mask == all_ones(width);
  endfunction

  // First and last rows, rows beside a power of two, a few hot rows or any row
  function automatic int unsigned pick_addr(int unsigned depth, int unsigned hot[HOT_ROWS]);
    int unsigned roll;
    int unsigned edge_row;
    roll = $urandom_range(99);
    if (roll < 10) return 0;
    if (roll < 20) return depth - 1;
    if (roll < 35) begin
      edge_row = 1 << $urandom_range($clog2(depth) - 1);
      return edge_row - $urandom_range(1);
    end
    if (roll < 35 + mix_hot) return hot[$urandom_range(HOT_ROWS-1)];
    return $urandom_range(depth - 1);
  endfunction

  // ONE-PORT RAMS
  for (genvar i = 0; i < NUM_1P; i++) begin : g_1p
    localparam int unsigned DEPTH = DEPTH_1P[i];
    localparam int unsigned WIDTH = WIDTH_1P[i];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic re;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] wmask;
    logic [WIDTH-1:0] rdata;

    hm_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_re   (re),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .i_wmask(wmask),
        .o_rdata(rdata)
    );

    // Reference rows, the bits written so far and rows last written with part of a mask
    word_t mem[DEPTH];
    word_t known[DEPTH];
    bit partial[DEPTH];

    // Reads in flight, the newest first
    read_t pipe[2];
    read_t shown;
    int unsigned shown_age;

    string name;
    phase_e last_phase;
    int unsigned ptr;
    bit step;
    int unsigned gap_left;
    int unsigned hot[HOT_ROWS];
    bit last_re;
    bit last_we;
    int unsigned last_addr;
    bit ended;

    int unsigned reads;
    int unsigned writes;
    int unsigned full_checks;
    int unsigned read_first;
    int unsigned read_last;
    int unsigned write_first;
    int unsigned write_last;
    int unsigned read_b2b;
    int unsigned read_after_gap;
    int unsigned read_after_write;
    int unsigned write_after_read;
    int unsigned read_partial;
    int unsigned held;

    initial begin
      name = $sformatf("1p %0dx%0d", DEPTH, WIDTH);
      foreach (mem[r]) begin
        mem[r] = '0;
        known[r] = '0;
        partial[r] = 1'b0;
      end
      pipe[0].valid = 1'b0;
      pipe[1].valid = 1'b0;
      shown.valid = 1'b0;
      shown_age = 0;
      last_phase = PH_IDLE;
      ptr = 0;
      step = 1'b0;
      gap_left = 0;
      last_re = 1'b0;
      last_we = 1'b0;
      last_addr = 0;
      ended = 1'b0;
      reads = 0;
      writes = 0;
      full_checks = 0;
      held = 0;
      read_first = 0;
      read_last = 0;
      write_first = 0;
      write_last = 0;
      read_b2b = 0;
      read_after_gap = 0;
      read_after_write = 0;
      write_after_read = 0;
      read_partial = 0;
      re = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      wmask = '0;
    end

    // Inputs change on the falling edge only. A read issued there is checked
    // from the second falling edge on, and until the next read's data.
    always @(negedge clk) begin
      bit do_read;
      bit do_write;
      int unsigned row;
      word_t data;
      word_t mask;

      if (phase != last_phase) begin
        ptr  = (phase == PH_SCAN_DOWN) ? DEPTH - 1 : 0;
        step = 1'b0;
        if (phase == PH_FILL || phase == PH_RANDOM) begin
          foreach (hot[k]) hot[k] = $urandom_range(DEPTH - 1);
        end
        last_phase = phase;
      end

      check_output(name, WIDTH, word_t'(rdata), pipe, shown, shown_age, full_checks, held);

      // Next access
      do_read = 1'b0;
      do_write = 1'b0;
      row = $urandom_range(DEPTH - 1);
      data = random_bits(WIDTH);
      mask = random_mask(WIDTH);
      case (phase)
        PH_FILL: begin
          if (ptr < DEPTH) begin
            do_write = 1'b1;
            row = ptr;
            mask = all_ones(WIDTH);
            ptr++;
          end
        end
        PH_SCAN_UP: begin
          if (ptr < DEPTH) begin
            do_read = 1'b1;
            row = ptr;
            ptr++;
          end
        end
        // Each row is written under a random mask and read in the next cycle
        PH_SCAN_DOWN: begin
          if (ptr < DEPTH) begin
            row = ptr;
            do_write = !step;
            do_read = step;
            if (step) ptr = (ptr == 0) ? DEPTH : ptr - 1;
            step = !step;
          end
        end
        PH_RANDOM: begin
          if (gap_left > 0) begin
            gap_left--;
          end else if ($urandom_range(99) < mix_gap) begin
            gap_left = $urandom_range(16, 1) - 1;
          end else if ($urandom_range(99) >= mix_idle) begin
            row = pick_addr(DEPTH, hot);
            do_read = $urandom_range(99) < mix_read;
            do_write = !do_read;
          end
        end
        default: ;
      endcase

      // Reference
      if (do_write) begin
        mem[row] = (mem[row] & ~mask) | (data & mask);
        known[row] = known[row] | mask;
        partial[row] = !full_mask(mask, WIDTH);
        writes++;
        if (row == 0) write_first++;
        if (row == DEPTH - 1) write_last++;
        if (last_re) write_after_read++;
      end
      pipe[0].valid = do_read;
      if (do_read) begin
        pipe[0].addr  = row;
        pipe[0].data  = mem[row];
        pipe[0].known = known[row];
        reads++;
        if (row == 0) read_first++;
        if (row == DEPTH - 1) read_last++;
        if (last_re) read_b2b++;
        if (!last_re && !last_we) read_after_gap++;
        if (last_we && last_addr == row) read_after_write++;
        if (partial[row]) read_partial++;
      end
      last_re = do_read;
      last_we = do_write;
      last_addr = row;

      re = do_read;
      we = do_write;
      addr = ADDR_W'(row);
      wdata = WIDTH'(data);
      wmask = WIDTH'(mask);

      if (phase == PH_END && !ended) begin
        ended = 1'b1;
        $display("RAM %s: %0d reads, %0d writes, %0d fully known reads, %0d held cycles", name,
                 reads, writes, full_checks, held);
        require(name, full_checks, "read of a fully written row");
        require(name, read_first, "read of the first row");
        require(name, read_last, "read of the last row");
        require(name, write_first, "write of the first row");
        require(name, write_last, "write of the last row");
        require(name, read_b2b, "reads back to back");
        require(name, read_after_gap, "read after an idle cycle");
        require(name, read_after_write, "read of the row written in the cycle before");
        require(name, write_after_read, "write in the cycle after a read");
        require(name, read_partial, "read of a row last written under part of a mask");
        require(name, held, "output held after its read");
      end
    end
  end

  // TWO-PORT RAMS
  for (genvar i = 0; i < NUM_2P; i++) begin : g_2p
    localparam int unsigned DEPTH = DEPTH_2P[i];
    localparam int unsigned WIDTH = WIDTH_2P[i];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic re;
    logic [ADDR_W-1:0] raddr;
    logic [WIDTH-1:0] rdata;
    logic we;
    logic [ADDR_W-1:0] waddr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] wmask;

    hm_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_wmask(wmask)
    );

    word_t mem[DEPTH];
    word_t known[DEPTH];
    bit partial[DEPTH];

    read_t pipe[2];
    read_t shown;
    int unsigned shown_age;

    string name;
    phase_e last_phase;
    int unsigned ptr;
    int unsigned gap_left;
    int unsigned hot[HOT_ROWS];
    bit last_re;
    bit last_we;
    int unsigned last_waddr;
    bit ended;

    int unsigned reads;
    int unsigned writes;
    int unsigned full_checks;
    int unsigned read_first;
    int unsigned read_last;
    int unsigned write_first;
    int unsigned write_last;
    int unsigned read_b2b;
    int unsigned read_after_gap;
    int unsigned read_after_write;
    int unsigned read_partial;
    int unsigned same_row;
    int unsigned same_row_partial;
    int unsigned other_row;
    int unsigned held;

    initial begin
      name = $sformatf("2p %0dx%0d", DEPTH, WIDTH);
      foreach (mem[r]) begin
        mem[r] = '0;
        known[r] = '0;
        partial[r] = 1'b0;
      end
      pipe[0].valid = 1'b0;
      pipe[1].valid = 1'b0;
      shown.valid = 1'b0;
      shown_age = 0;
      last_phase = PH_IDLE;
      ptr = 0;
      gap_left = 0;
      last_re = 1'b0;
      last_we = 1'b0;
      last_waddr = 0;
      ended = 1'b0;
      reads = 0;
      writes = 0;
      full_checks = 0;
      held = 0;
      read_first = 0;
      read_last = 0;
      write_first = 0;
      write_last = 0;
      read_b2b = 0;
      read_after_gap = 0;
      read_after_write = 0;
      read_partial = 0;
      same_row = 0;
      same_row_partial = 0;
      other_row = 0;
      re = 1'b0;
      raddr = '0;
      we = 1'b0;
      waddr = '0;
      wdata = '0;
      wmask = '0;
    end

    always @(negedge clk) begin
      bit do_read;
      bit do_write;
      int unsigned rrow;
      int unsigned wrow;
      word_t data;
      word_t mask;

      if (phase != last_phase) begin
        ptr = 0;
        if (phase == PH_FILL || phase == PH_RANDOM) begin
          foreach (hot[k]) hot[k] = $urandom_range(DEPTH - 1);
        end
        last_phase = phase;
      end

      check_output(name, WIDTH, word_t'(rdata), pipe, shown, shown_age, full_checks, held);

      // Next access
      do_read = 1'b0;
      do_write = 1'b0;
      rrow = $urandom_range(DEPTH - 1);
      wrow = $urandom_range(DEPTH - 1);
      data = random_bits(WIDTH);
      mask = random_mask(WIDTH);
      case (phase)
        // Each row is read back in the cycle after its write
        PH_FILL: begin
          if (ptr < DEPTH) begin
            do_write = 1'b1;
            wrow = ptr;
            mask = all_ones(WIDTH);
          end
          if (ptr > 0 && ptr <= DEPTH) begin
            do_read = 1'b1;
            rrow = ptr - 1;
          end
          if (ptr <= DEPTH) ptr++;
        end
        // Reads climb while writes under random masks come down
        PH_SCAN_UP: begin
          if (ptr < DEPTH) begin
            do_read = 1'b1;
            rrow = ptr;
            do_write = 1'b1;
            wrow = DEPTH - 1 - ptr;
            ptr++;
          end
        end
        // Every row read and written in the same cycle
        PH_SCAN_DOWN: begin
          if (ptr < DEPTH) begin
            do_read = 1'b1;
            do_write = 1'b1;
            rrow = DEPTH - 1 - ptr;
            wrow = rrow;
            ptr++;
          end
        end
        PH_RANDOM: begin
          if (gap_left > 0) begin
            gap_left--;
          end else if ($urandom_range(99) < mix_gap) begin
            gap_left = $urandom_range(16, 1) - 1;
          end else begin
            do_read = $urandom_range(99) < mix_read;
            do_write = $urandom_range(99) < mix_write;
            rrow = pick_addr(DEPTH, hot);
            wrow = pick_addr(DEPTH, hot);
            if (do_read && do_write && $urandom_range(99) < mix_same) wrow = rrow;
          end
        end
        default: ;
      endcase

      // Reference. A read of the row written in the same cycle sees the new
      // bits under the mask.
      if (do_write) begin
        mem[wrow] = (mem[wrow] & ~mask) | (data & mask);
        known[wrow] = known[wrow] | mask;
        partial[wrow] = !full_mask(mask, WIDTH);
        writes++;
        if (wrow == 0) write_first++;
        if (wrow == DEPTH - 1) write_last++;
      end
      pipe[0].valid = do_read;
      if (do_read) begin
        pipe[0].addr  = rrow;
        pipe[0].data  = mem[rrow];
        pipe[0].known = known[rrow];
        reads++;
        if (rrow == 0) read_first++;
        if (rrow == DEPTH - 1) read_last++;
        if (last_re) read_b2b++;
        if (!last_re && !last_we) read_after_gap++;
        if (last_we && last_waddr == rrow) read_after_write++;
        if (partial[rrow]) read_partial++;
        if (do_write && wrow == rrow) begin
          same_row++;
          if (!full_mask(mask, WIDTH) && mask != '0) same_row_partial++;
        end
        if (do_write && wrow != rrow) other_row++;
      end
      last_re = do_read;
      last_we = do_write;
      last_waddr = wrow;

      re = do_read;
      raddr = ADDR_W'(rrow);
      we = do_write;
      waddr = ADDR_W'(wrow);
      wdata = WIDTH'(data);
      wmask = WIDTH'(mask);

      if (phase == PH_END && !ended) begin
        ended = 1'b1;
        $display(
            "RAM %s: %0d reads, %0d writes, %0d same-row, %0d fully known reads, %0d held cycles",
            name, reads, writes, same_row, full_checks, held);
        require(name, full_checks, "read of a fully written row");
        require(name, read_first, "read of the first row");
        require(name, read_last, "read of the last row");
        require(name, write_first, "write of the first row");
        require(name, write_last, "write of the last row");
        require(name, read_b2b, "reads back to back");
        require(name, read_after_gap, "read after an idle cycle");
        require(name, read_after_write, "read of the row written in the cycle before");
        require(name, read_partial, "read of a row last written under part of a mask");
        require(name, same_row_partial, "read and partial write of one row in one cycle");
        require(name, other_row, "read and write of different rows in one cycle");
        require(name, held, "output held after its read");
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) count_cycle();

  // PHASES
  // The phase changes on the rising edge, and every RAM's driver takes it
  // up at the next falling edge.
  task automatic run_phase(phase_e next_phase, int unsigned cycles);
    phase = next_phase;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic fill();
    run_phase(PH_FILL, MAX_DEPTH + 4);
  endtask

  task automatic set_mix(int unsigned idle, int unsigned read, int unsigned write,
                         int unsigned same, int unsigned hot, int unsigned gap);
    mix_idle  = idle;
    mix_read  = read;
    mix_write = write;
    mix_same  = same;
    mix_hot   = hot;
    mix_gap   = gap;
  endtask

  // Every row written, read in order and rewritten, with idle cycles between
  task automatic test_sweep();
    fill();
    run_phase(PH_IDLE, 3);
    run_phase(PH_SCAN_UP, MAX_DEPTH + 2);
    run_phase(PH_IDLE, 5);
    run_phase(PH_SCAN_DOWN, 2 * MAX_DEPTH + 2);
    run_phase(PH_IDLE, 3);
    run_phase(PH_SCAN_UP, MAX_DEPTH + 2);
  endtask

  task automatic test_random();
    fill();
    set_mix(20, 50, 50, 30, 20, 3);
    run_phase(PH_RANDOM, random_cycles);
  endtask

  // Reads and writes crowd onto a few rows
  task automatic test_collide();
    fill();
    set_mix(5, 50, 70, 60, 60, 1);
    run_phase(PH_RANDOM, random_cycles);
  endtask

  // Rare accesses with long gaps on arrays that were never filled
  task automatic test_sparse();
    set_mix(60, 50, 40, 30, 30, 10);
    run_phase(PH_RANDOM, random_cycles);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("CYCLES=%d", random_cycles)) random_cycles = RANDOM_CYCLES;
    cyc = 0;
    checks = 0;
    errors = 0;
    set_mix(20, 50, 50, 30, 20, 3);
    phase = PH_IDLE;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "sweep":   test_sweep();
      "random":  test_random();
      "collide": test_collide();
      "sparse":  test_sparse();
      default:   fail({"unknown test ", test_name});
    endcase

    run_phase(PH_IDLE, 8);
    run_phase(PH_END, 2);
    finish();
  end

endmodule
