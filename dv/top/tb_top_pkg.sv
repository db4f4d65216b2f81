package tb_top_pkg;
  import hm_pkg::*;

  localparam int unsigned FAST_PORTS = 4;  // ports 0 to 3 run at 10 Gb/s

  // Rates in bit/s, sized so that products stay 64-bit
  localparam longint unsigned MBPS = 64'd1_000_000;
  localparam longint unsigned GBPS = 64'd1_000_000_000;

  // CLOCK AND TIME
  localparam longint unsigned CYCLE_PS = 10_417;  // the PTP source advances this much per cycle
  localparam longint unsigned PS_PER_NS = 1_000;
  localparam longint unsigned NS_PER_S = 1_000_000_000;
  localparam int unsigned PREAMBLE_GAP = 20;
  localparam int unsigned MIN_FRAME = 64;
  localparam int unsigned MAX_FRAME = 1522;
  localparam int unsigned LAG_MAX_NS = 3_980;
  localparam int unsigned DISPATCH_BOUND_NS = 4_400;

  // REGISTERS
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_STATUS = 16'h0004;
  localparam logic [15:0] REG_INT_STATUS = 16'h0008;
  localparam logic [15:0] REG_INT_ENABLE = 16'h000C;
  localparam logic [15:0] REG_CMD = 16'h0010;
  localparam logic [15:0] REG_CMD_INDEX = 16'h0014;
  localparam logic [15:0] REG_CMD_STATUS = 16'h0018;
  localparam logic [15:0] REG_ECC_INJECT = 16'h001C;
  localparam logic [15:0] REG_MALFORMED_COUNT = 16'h0020;
  localparam logic [15:0] REG_RANGE_COUNT = 16'h0024;
  localparam logic [15:0] REG_MULTI_HIT_COUNT = 16'h0028;
  localparam logic [15:0] REG_ECC_CORR_COUNT = 16'h002C;
  localparam logic [15:0] REG_ECC_UNCORR_COUNT = 16'h0030;
  localparam logic [15:0] REG_ECC_LAST = 16'h0034;
  localparam logic [15:0] REG_SEQ_TICK = 16'h0038;
  localparam logic [15:0] REG_SEQ_TICK_COUNT = 16'h003C;
  localparam logic [15:0] REG_DATA = 16'h0040;
  localparam logic [15:0] REG_PORT_CFG = 16'h0100;
  localparam logic [31:0] BLOCK_ID = 32'h484D5046;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // HOST REQUESTS
  typedef enum logic [1:0] {
    HOST_WRITE,
    HOST_READ,
    HOST_CMD
  } host_kind_e;

  typedef struct {
    host_kind_e        kind;
    logic [15:0]       addr;
    logic [31:0]       data;
    cmd_op_e           op;
    table_e            tbl;
    int unsigned       index;
    logic [DATA_W-1:0] wdata;
    int unsigned       words;
  } host_request_t;

  typedef struct {
    logic [31:0]       data;
    cmd_err_e          err;
    logic [DATA_W-1:0] rdata;
    bit                lost;   // cut off by a reset of the block
  } host_reply_t;

  // FRAMES
  typedef struct {
    desc_t           desc;
    longint unsigned ts;           // linear timestamp, ns
    longint unsigned ready_ps;     // earliest offer, testbench time
    bit              check_bound;  // subject to the timestamp-to-dispatch bound
  } tb_frame_t;

  typedef struct {
    result_t         res;
    longint unsigned disp_cycle;
    desc_t           desc;
    longint unsigned t_local;
    bit              judged;  // the test checks the result, not the scoreboard
  } tb_expect_t;

  typedef struct {
    logic [15:0]     addr;
    logic [31:0]     data;
    longint unsigned cycle;  // of RVALID
  } tb_read_t;

  function automatic void split_time(longint unsigned t, output logic [PTP_SEC_W-1:0] sec,
                                     output logic [PTP_NS_W-1:0] ns);
    sec = t / NS_PER_S;
    ns  = t % NS_PER_S;
  endfunction

  // PORT MODEL
  // Frames arrive back to back or with random idle time and are offered
  // after a lag that wanders between 0 and LAG_MAX_NS. Two offers are never
  // closer than the wire time of the later frame, measured on intended times,
  // so that cycle rounding does not accumulate into extra lag.
  class tb_port;
    int unsigned      index;
    bit               fast;
    bit               enabled;
    bit               keeps_rate;
    int unsigned      len_min;
    int unsigned      len_max;
    int unsigned      gap_max_ns;
    int unsigned      lag_max_ns;
    bit               dei_random;
    // Templates in turn rather than at random, and numbered frames
    bit               round_robin;
    bit               seq_on;
    int unsigned      template_next;
    shortint unsigned seq_next        [$];
    longint unsigned  lag_ns;
    desc_t            templates       [$];
    tb_frame_t        queue           [$];
    longint unsigned  next_arrival_ps;
    int unsigned      next_length;
    longint unsigned  last_offer_ps;
    int unsigned      generated;
    int unsigned      offered;

    function new(int unsigned index);
      this.index = index;
      fast = index < FAST_PORTS;
      enabled = 0;
      keeps_rate = 1;
      len_min = MIN_FRAME;
      len_max = MIN_FRAME;
      gap_max_ns = 0;
      lag_max_ns = LAG_MAX_NS;
      dei_random = 0;
      round_robin = 0;
      seq_on = 0;
      template_next = 0;
      lag_ns = 0;
      next_arrival_ps = 0;
      next_length = MIN_FRAME;
      last_offer_ps = 0;
      generated = 0;
      offered = 0;
    endfunction

    function longint unsigned wire_ps(int unsigned length);
      return longint'(length + PREAMBLE_GAP) * 8 * (fast ? 100 : 1000);
    endfunction

    // A frame ends one wire time after the previous one at the earliest.
    function void start(longint unsigned now_ps);
      enabled = 1;
      next_length = len_min + $urandom_range(len_max - len_min);
      if (next_arrival_ps < now_ps) next_arrival_ps = now_ps + wire_ps(next_length);
    endfunction

    function void flush();
      queue.delete();
    endfunction

    // New arrivals up to now, stamped with the PTP time of their arrival
    function void generate_frames(longint unsigned now_ps, longint signed ptp_offset_ns);
      tb_frame_t   frame;
      int unsigned length;
      int          step;
      int unsigned pick;
      while (enabled && templates.size() > 0 && next_arrival_ps <= now_ps) begin
        length = next_length;
        if (round_robin) begin
          pick = template_next % templates.size();
          template_next++;
        end else begin
          pick = $urandom_range(templates.size() - 1);
        end
        frame.desc = templates[pick];
        if (seq_on && pick < seq_next.size()) begin
          frame.desc.seq_valid = 1;
          frame.desc.seq_num   = seq_next[pick];
          seq_next[pick]++;
        end
        frame.desc.port   = index;
        frame.desc.length = length;
        if (dei_random) frame.desc.dei = $urandom_range(1);
        frame.ts = longint'(next_arrival_ps / PS_PER_NS) + ptp_offset_ns;
        split_time(frame.ts, frame.desc.ts_sec, frame.desc.ts_ns);
        step = $urandom_range(100) - 50;
        if (step < 0 && lag_ns < -step) lag_ns = 0;
        else lag_ns = lag_ns + step;
        if (lag_ns > lag_max_ns) lag_ns = lag_max_ns;
        frame.ready_ps = next_arrival_ps + lag_ns * PS_PER_NS;
        frame.check_bound = 1;
        queue.push_back(frame);
        generated++;
        next_length = len_min + $urandom_range(len_max - len_min);
        next_arrival_ps += wire_ps(next_length) + longint'($urandom_range(gap_max_ns)) * PS_PER_NS;
      end
    endfunction

    function bit next_offer(longint unsigned now_ps, output tb_frame_t frame);
      longint unsigned intended;
      if (queue.size() == 0) return 0;
      intended = queue[0].ready_ps;
      if (last_offer_ps + wire_ps(queue[0].desc.length) > intended) begin
        intended = last_offer_ps + wire_ps(queue[0].desc.length);
      end
      if (intended > now_ps) return 0;
      frame = queue.pop_front();
      last_offer_ps = intended;
      offered++;
      return 1;
    endfunction
  endclass

endpackage
