// STUCK BITS UNDER THE SCRUBBER
// One row of each one-port pipeline table (a SID way row, a filter-index row
// and a filter row) has a data bit held at the wrong value in its RAM model
// for the whole test, so every read of it corrects an error and no
// write-back clears it. The next row of each table gets a fresh single-bit
// error before every pass. In every pass each of the six rows is read and
// counted once, and the next rows are written back clean, whatever the held
// rows do. Nothing else reads the rows, so each pass adds exactly six to
// ECC_CORR_COUNT.
localparam int unsigned STUCK_PASSES = 4;
localparam int unsigned STUCK_SID_ROW = 700;  // way 0
localparam int unsigned STUCK_IDX_ROW = 900;  // handle
localparam int unsigned STUCK_CFG_ROW = 500;  // filter
localparam int unsigned STUCK_MARK_ROW = 3_000;  // scrub row between the passes
localparam int unsigned STUCK_BIT = 3;  // a data bit of the row or entry
localparam int unsigned STUCK_PCP = 5;  // filter-index entry with the error
localparam int unsigned STUCK_ROWS = 3;
localparam int unsigned STUCK_ROW_MAX_W = 512;
localparam int unsigned STUCK_IDX_ENTRY_W = $bits(filter_idx_t) + ecc_code_w($bits(filter_idx_t));

typedef enum {
  STUCK_SID,
  STUCK_IDX,
  STUCK_CFG
} stuck_table_e;

bit stuck_on;
logic [STUCK_ROW_MAX_W-1:0] stuck_word[STUCK_ROWS];  // clean word of each stuck row

function automatic int unsigned stuck_row(stuck_table_e t);
  case (t)
    STUCK_SID: return STUCK_SID_ROW;
    STUCK_IDX: return STUCK_IDX_ROW;
    default:   return STUCK_CFG_ROW;
  endcase
endfunction

// Bit of the word that the stuck bit and the injected error use
function automatic int unsigned stuck_bit(stuck_table_e t);
  return t == STUCK_IDX ? STUCK_PCP * STUCK_IDX_ENTRY_W + STUCK_BIT : STUCK_BIT;
endfunction

// The tiled build holds these tables in macro models, and the netlist build
// has no scrub instance, so the paths reach nothing there.
`ifdef HM_RAM_TILES
  `define TB_NO_STUCK_RAMS
`endif
`ifdef NETLIST
  `define TB_NO_STUCK_RAMS
`endif

`ifndef TB_NO_STUCK_RAMS
function automatic logic [STUCK_ROW_MAX_W-1:0] stuck_ram_row(stuck_table_e t, int unsigned r);
  case (t)
    STUCK_SID: return STUCK_ROW_MAX_W'(u_dut_scrub.u_sid.u_ways.g_way[0].u_ram.g_array.mem[r]);
    STUCK_IDX: return STUCK_ROW_MAX_W'(u_dut_scrub.u_filter.u_idx.u_idx_ram.g_array.mem[r]);
    default:   return STUCK_ROW_MAX_W'(u_dut_scrub.u_filter.u_cfg.u_cfg_ram.g_array.mem[r]);
  endcase
endfunction

function automatic void stuck_ram_put(stuck_table_e t, int unsigned r,
                                      logic [STUCK_ROW_MAX_W-1:0] row);
  case (t)
    STUCK_SID:
    u_dut_scrub.u_sid.u_ways.g_way[0].u_ram.g_array.mem[r] =
        row[$bits(u_dut_scrub.u_sid.u_ways.g_way[0].u_ram.g_array.mem[0])-1:0];
    STUCK_IDX:
    u_dut_scrub.u_filter.u_idx.u_idx_ram.g_array.mem[r] =
        row[$bits(u_dut_scrub.u_filter.u_idx.u_idx_ram.g_array.mem[0])-1:0];
    default:
    u_dut_scrub.u_filter.u_cfg.u_cfg_ram.g_array.mem[r] =
        row[$bits(u_dut_scrub.u_filter.u_cfg.u_cfg_ram.g_array.mem[0])-1:0];
  endcase
endfunction
`else
function automatic logic [STUCK_ROW_MAX_W-1:0] stuck_ram_row(stuck_table_e t, int unsigned r);
  fail("table RAM rows are not reachable in this build");
  return '0;
endfunction

function automatic void stuck_ram_put(stuck_table_e t, int unsigned r,
                                      logic [STUCK_ROW_MAX_W-1:0] row);
  fail("table RAM rows are not reachable in this build");
endfunction
`endif

// The RAM model writes on the rising edge, so the bits are put back on
// every falling edge and each read finds them. This runs as a process of
// the test alone, so that no other test starts with one more process.
task automatic stuck_hold();
  while (stuck_on) begin
    @(negedge clk);
    for (int k = 0; k < STUCK_ROWS; k++) begin
      stuck_table_e t;
      logic [STUCK_ROW_MAX_W-1:0] row;
      t = stuck_table_e'(k);
      row = stuck_ram_row(t, stuck_row(t));
      row[stuck_bit(t)] = !stuck_word[k][stuck_bit(t)];
      stuck_ram_put(t, stuck_row(t), row);
    end
  end
endtask

// Waits for the scrub op of the row on the dispatch trace
task automatic stuck_wait_scrub(int unsigned row);
  while (scrub_seen && scrub_last == row) run_cycles(1);
  while (!(scrub_seen && scrub_last == row)) run_cycles(1);
endtask

task automatic test_scrub_stuck_rows();
  sid_way_row_t way_row;
  logic [STUCK_ROW_MAX_W-1:0] next_word[STUCK_ROWS];
  logic [STUCK_ROW_MAX_W-1:0] row;
  start_block();

  // Clean rows, written by the host
  for (int unsigned r = STUCK_SID_ROW; r <= STUCK_SID_ROW + 1; r++) begin
    way_row = '0;
    way_row.valid = 1;
    way_row.port_mask = NUM_PORTS'(r);
    way_row.handle = HANDLE_W'(r);
    way_row.key_half = HALF_KEY_W'({scramble(r, 1), scramble(r, 2)});
    table_write(TBL_SID_WAY, r, DATA_W'(way_row), $bits(sid_way_row_t));
  end
  for (int unsigned r = STUCK_IDX_ROW; r <= STUCK_IDX_ROW + 1; r++) begin
    filter_idx_all(r, r % FILTERS);
  end
  for (int unsigned r = STUCK_CFG_ROW; r <= STUCK_CFG_ROW + 1; r++) begin
    filter_write(r, filter_cfg(64 + r, 0, -1, int'(r)));
  end
  for (int k = 0; k < STUCK_ROWS; k++) begin
    stuck_word[k] = stuck_ram_row(stuck_table_e'(k), stuck_row(stuck_table_e'(k)));
    next_word[k]  = stuck_ram_row(stuck_table_e'(k), stuck_row(stuck_table_e'(k)) + 1);
  end

  stuck_wait_scrub(STUCK_MARK_ROW);
  stuck_on = 1;
  fork
    stuck_hold();
  join_none
  ecc_counts(corr_seen, uncorr_seen);
  for (int pass = 0; pass < STUCK_PASSES; pass++) begin
    for (int k = 0; k < STUCK_ROWS; k++) begin
      row = next_word[k];
      row[stuck_bit(stuck_table_e'(k))] = !row[stuck_bit(stuck_table_e'(k))];
      stuck_ram_put(stuck_table_e'(k), stuck_row(stuck_table_e'(k)) + 1, row);
    end
    stuck_wait_scrub(STUCK_MARK_ROW);
    ecc_expect(2 * STUCK_ROWS, 0, $sformatf("pass %0d over three stuck rows", pass));
    for (int k = 0; k < STUCK_ROWS; k++) begin
      stuck_table_e t;
      t = stuck_table_e'(k);
      check(stuck_ram_row(t, stuck_row(t) + 1) == next_word[k], $sformatf(
            "pass %0d: %s row %0d not written back clean", pass, t.name(), stuck_row(t) + 1));
    end
  end
  stuck_on = 0;
  $display("MEASURE scrub_stuck_rows passes=%0d corrected_per_pass=%0d", STUCK_PASSES,
           2 * STUCK_ROWS);
endtask

`include "tb_top_scrub_load.svh"
