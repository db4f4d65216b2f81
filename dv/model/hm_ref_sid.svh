class hm_ref_sid;

  localparam logic [31:0] POLY[SID_WAYS] = '{
      32'h04C11DB7,
      32'h1EDC6F41,
      32'h741B8CD7,
      32'h814141AB
  };

  int unsigned  rows;
  sid_way_row_t way_row   [     SID_WAYS] [];
  bit           way_poison[     SID_WAYS] [];
  sid_cam_row_t cam       [SID_CAM_DEPTH];
  port_cfg_t    port_cfg  [    NUM_PORTS];

  function new(int unsigned rows);
    this.rows = rows;
    foreach (way_row[w]) begin
      way_row[w] = new[rows];
      way_poison[w] = new[rows];
    end
    reset();
  endfunction

  function void reset();
    foreach (way_row[w, r]) begin
      way_row[w][r] = '0;
      way_poison[w][r] = 0;
    end
    foreach (cam[i]) cam[i] = '0;
    foreach (port_cfg[p]) port_cfg[p] = '0;
  endfunction

  // KEY AND HASHES
  static function sid_fn_e select_fn(desc_t d, port_cfg_t cfg);
    case (d.l3_type)
      L3_IPV4: return cfg.fn_ipv4;
      L3_IPV6: return cfg.fn_ipv6;
      default: return cfg.fn_other;
    endcase
  endfunction

  // Returns the key; fn is SID_FN_OFF when the frame has no key.
  static function logic [KEY_W-1:0] build_key(desc_t d, port_cfg_t cfg, output sid_fn_e fn);
    logic [    VID_W-1:0] vid;
    logic [    MAC_W-1:0] da;
    logic [     IP_W-1:0] src_ip;
    logic [     IP_W-1:0] dst_ip;
    logic [          5:0] dscp;
    logic [          7:0] proto;
    logic [L4_PORT_W-1:0] src_port;
    logic [L4_PORT_W-1:0] dst_port;
    logic [    KEY_W-1:0] key;

    fn  = select_fn(d, cfg);
    vid = d.vlan_tagged ? d.vid : '0;
    key = '0;

    case (fn)
      SID_FN_NULL: begin
        key[181+:3] = {fn, 1'b0};
        key[MAC_W+VID_W-1:0] = {d.da, vid};
      end
      SID_FN_SMAC: begin
        key[181+:3] = {fn, 1'b0};
        key[MAC_W+VID_W-1:0] = {d.sa, vid};
      end
      SID_FN_IP: begin
        da = cfg.ip_mask[IPM_DA] ? d.da : '0;
        if (!cfg.ip_mask[IPM_VID]) vid = '0;
        src_ip = cfg.ip_mask[IPM_SRC_IP] ? d.src_ip : '0;
        dst_ip = cfg.ip_mask[IPM_DST_IP] ? d.dst_ip : '0;
        dscp = cfg.ip_mask[IPM_DSCP] ? d.dscp : '0;
        proto = cfg.ip_mask[IPM_PROTO] ? d.ip_proto : '0;
        src_port = (cfg.ip_mask[IPM_SRC_PORT] && d.l4_valid) ? d.src_port : '0;
        dst_port = (cfg.ip_mask[IPM_DST_PORT] && d.l4_valid) ? d.dst_port : '0;
        if (d.l3_type == L3_IPV6) begin
          key[367:365] = 3'b111;
          key[361:0]   = {da, vid, src_ip, dst_ip, dscp, proto, src_port, dst_port};
        end else begin
          key[181+:3] = {fn, 1'b0};
          key[169:0]  = {da, vid, src_ip[31:0], dst_ip[31:0], dscp, proto, src_port, dst_port};
        end
      end
      default: ;
    endcase
    return key;
  endfunction

  static function logic [31:0] crc(logic [KEY_W-1:0] key, logic [31:0] poly);
    logic [31:0] value;
    logic        feedback;
    value = '1;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      feedback = value[31] ^ key[i];
      value = {value[30:0], 1'b0} ^ (feedback ? poly : 32'h0);
    end
    return value;
  endfunction

  function int unsigned row_of(int unsigned way, logic [KEY_W-1:0] key);
    logic [31:0] value;
    value = crc(key, POLY[way]);
    return value & (rows - 1);
  endfunction

  // MATCHING
  function bit way_match(int unsigned way, logic [KEY_W-1:0] key, int unsigned port);
    sid_way_row_t row;
    row = way_row[way][row_of(way, key)];
    return row.valid && !row.wide && row.key_half == key[HALF_KEY_W-1:0] &&
      key[KEY_W-1:HALF_KEY_W] == '0 && row.port_mask[port];
  endfunction

  function bit pair_match(int unsigned even, logic [KEY_W-1:0] key, int unsigned port);
    sid_way_row_t low;
    sid_way_row_t high;
    low  = way_row[even][row_of(even, key)];
    high = way_row[even+1][row_of(even+1, key)];
    return low.valid && high.valid && low.wide && high.wide && !low.upper && high.upper &&
      low.pair_tag == high.pair_tag && low.key_half == key[HALF_KEY_W-1:0] &&
      high.key_half == key[KEY_W-1:HALF_KEY_W] && low.port_mask[port];
  endfunction

  // Way rows a lookup of this key reads, for double-bit error checks
  function bit reads_poison(logic [KEY_W-1:0] key);
    for (int w = 0; w < SID_WAYS; w++) begin
      if (way_poison[w][row_of(w, key)]) return 1;
    end
    return 0;
  endfunction

  // Candidate order: pair 0/1, way 0, way 1, pair 2/3, way 2, way 3, CAM
  function sid_lookup_t match_key(logic [KEY_W-1:0] key, int unsigned port);
    sid_lookup_t res;
    res = '0;
    for (int half = 0; half < 2; half++) begin
      int unsigned even;
      even = 2 * half;
      if (pair_match(even, key, port)) begin
        note_hit(res, way_row[even][row_of(even, key)].handle, 0, even * rows + row_of(even, key));
      end
      for (int w = even; w < even + 2; w++) begin
        if (way_match(w, key, port)) begin
          note_hit(res, way_row[w][row_of(w, key)].handle, 0, w * rows + row_of(w, key));
        end
      end
    end
    foreach (cam[i]) begin
      if (cam[i].valid && cam[i].key == key && cam[i].port_mask[port]) begin
        note_hit(res, cam[i].handle, 1, i);
      end
    end
    return res;
  endfunction

  static function void note_hit(ref sid_lookup_t res, input logic [HANDLE_W-1:0] handle,
                                input bit in_cam, input int unsigned location);
    if (!res.hit) begin
      res.hit = 1;
      res.handle = handle;
      res.in_cam = in_cam;
      res.location = location;
    end else if (res.handle != handle) begin
      res.multi_hit = 1;
    end
  endfunction

  // Full identification of a descriptor on its port, default handle included
  function sid_lookup_t identify(int unsigned port, desc_t d, output bit handle_valid,
                                 output logic [HANDLE_W-1:0] handle);
    sid_fn_e                 fn;
    logic        [KEY_W-1:0] key;
    sid_lookup_t             res;
    key = build_key(d, port_cfg[port], fn);
    res = '0;
    if (fn != SID_FN_OFF) res = match_key(key, port);
    handle_valid = res.hit || port_cfg[port].default_valid;
    handle = res.hit ? res.handle : port_cfg[port].default_handle;
    return res;
  endfunction

endclass
