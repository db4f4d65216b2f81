class hm_ref_stats;

  logic [CNT_W-1:0] filter_cnt[][NUM_FILTER_CNT];
  logic [CNT_W-1:0] meter_cnt [][ NUM_METER_CNT];

  function new(int unsigned filters, int unsigned meters);
    filter_cnt = new[filters];
    meter_cnt  = new[meters];
    reset();
  endfunction

  function void reset();
    foreach (filter_cnt[f, c]) filter_cnt[f][c] = '0;
    foreach (meter_cnt[m, c]) meter_cnt[m][c] = '0;
  endfunction

  function void update(stats_upd_t upd);
    if (upd.filter_valid) begin
      for (int c = 0; c < NUM_FILTER_CNT; c++) begin
        if (upd.filter_inc[c]) filter_cnt[upd.filter_id][c]++;
      end
    end
    if (upd.meter_valid) meter_cnt[upd.meter_id][upd.color]++;
  endfunction

  // Counter index: filter x 8 + counter, or meter x 4 + color
  function bit exists(table_e tbl, int unsigned index);
    if (tbl == TBL_FILTER_CNT) return index / 8 < filter_cnt.size() && index % 8 < NUM_FILTER_CNT;
    return index / 4 < meter_cnt.size() && index % 4 < NUM_METER_CNT;
  endfunction

  function logic [CNT_W-1:0] read(table_e tbl, int unsigned index, bit clear);
    logic [CNT_W-1:0] value;
    if (!exists(tbl, index)) return '0;
    if (tbl == TBL_FILTER_CNT) begin
      value = filter_cnt[index/8][index%8];
      if (clear) filter_cnt[index/8][index%8] = '0;
    end else begin
      value = meter_cnt[index/4][index%4];
      if (clear) meter_cnt[index/4][index%4] = '0;
    end
    return value;
  endfunction

endclass
