// Lookup key of a descriptor under its port's identification function.
module hm_sid_key
  import hm_pkg::*;
(
    // The timestamp, length and priority fields take no part in a key
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                    i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_cfg_t                i_port_cfg      [NUM_PORTS],
    output sid_fn_e                  o_fn,
    output logic      [   KEY_W-1:0] o_key,
    output logic                     o_default_valid,
    output logic      [HANDLE_W-1:0] o_default_handle
);

  localparam int unsigned DSCP_W = 6;
  localparam int unsigned PROTO_W = 8;
  localparam int unsigned MAC_KEY_W = MAC_W + VID_W;
  localparam int unsigned NARROW_IP_W = MAC_W + VID_W + 2 * IPV4_W + DSCP_W + PROTO_W + 2 * L4_PORT_W;
  localparam int unsigned WIDE_IP_W = MAC_W + VID_W + 2 * IP_W + DSCP_W + PROTO_W + 2 * L4_PORT_W;
  localparam int unsigned FN_LSB = HALF_KEY_W - 2;  // function code at K[183:182]
  localparam int unsigned WIDE_TAG_W = 3;  // K[367:365] = 3'b111 on a wide key

  port_cfg_t                 cfg;
  logic                      wide;
  logic      [    VID_W-1:0] vid;
  logic      [L4_PORT_W-1:0] src_port;
  logic      [L4_PORT_W-1:0] dst_port;

  // IP fields after the field mask
  logic      [    MAC_W-1:0] ip_da;
  logic      [    VID_W-1:0] ip_vid;
  logic      [     IP_W-1:0] ip_src;
  logic      [     IP_W-1:0] ip_dst;
  logic      [   DSCP_W-1:0] ip_dscp;
  logic      [  PROTO_W-1:0] ip_proto;
  logic      [L4_PORT_W-1:0] ip_src_port;
  logic      [L4_PORT_W-1:0] ip_dst_port;

  // PORT CONFIGURATION
  // A port number beyond the last port has every function off and no default
  always_comb begin
    cfg = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_desc.port == PORT_W'(p)) begin
        cfg = i_port_cfg[p];
      end
    end
  end

  assign o_default_valid  = cfg.default_valid;
  assign o_default_handle = cfg.default_handle;

  // FUNCTION BY FRAME CLASS
  always_comb begin
    case (i_desc.l3_type)
      L3_IPV4: o_fn = cfg.fn_ipv4;
      L3_IPV6: o_fn = cfg.fn_ipv6;
      default: o_fn = cfg.fn_other;
    endcase
  end

  assign wide = (o_fn == SID_FN_IP) && (i_desc.l3_type == L3_IPV6);

  // FIELDS
  assign vid = i_desc.vlan_tagged ? i_desc.vid : '0;
  assign src_port = i_desc.l4_valid ? i_desc.src_port : '0;
  assign dst_port = i_desc.l4_valid ? i_desc.dst_port : '0;

  assign ip_da = cfg.ip_mask[IPM_DA] ? i_desc.da : '0;
  assign ip_vid = cfg.ip_mask[IPM_VID] ? vid : '0;
  assign ip_src = cfg.ip_mask[IPM_SRC_IP] ? i_desc.src_ip : '0;
  assign ip_dst = cfg.ip_mask[IPM_DST_IP] ? i_desc.dst_ip : '0;
  assign ip_dscp = cfg.ip_mask[IPM_DSCP] ? i_desc.dscp : '0;
  assign ip_proto = cfg.ip_mask[IPM_PROTO] ? i_desc.ip_proto : '0;
  assign ip_src_port = cfg.ip_mask[IPM_SRC_PORT] ? src_port : '0;
  assign ip_dst_port = cfg.ip_mask[IPM_DST_PORT] ? dst_port : '0;

  // KEY LAYOUT
  always_comb begin
    o_key = '0;
    case (o_fn)
      SID_FN_NULL: begin
        o_key[FN_LSB+:2] = SID_FN_NULL;
        o_key[MAC_KEY_W-1:0] = {i_desc.da, vid};
      end
      SID_FN_SMAC: begin
        o_key[FN_LSB+:2] = SID_FN_SMAC;
        o_key[MAC_KEY_W-1:0] = {i_desc.sa, vid};
      end
      SID_FN_IP: begin
        if (wide) begin
          o_key[KEY_W-1-:WIDE_TAG_W] = '1;
          o_key[WIDE_IP_W-1:0] = {
            ip_da, ip_vid, ip_src, ip_dst, ip_dscp, ip_proto, ip_src_port, ip_dst_port
          };
        end else begin
          // Other frame classes take the low address bits as IPv4 does
          o_key[FN_LSB+:2] = SID_FN_IP;
          o_key[NARROW_IP_W-1:0] = {
            ip_da,
            ip_vid,
            ip_src[IPV4_W-1:0],
            ip_dst[IPV4_W-1:0],
            ip_dscp,
            ip_proto,
            ip_src_port,
            ip_dst_port
          };
        end
      end
      default: ;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (MAC_KEY_W <= FN_LSB && NARROW_IP_W <= FN_LSB)
    else $error("hm_sid_key: narrow fields reach the function code");
    assert (WIDE_IP_W <= KEY_W - WIDE_TAG_W && WIDE_IP_W > HALF_KEY_W)
    else $error("hm_sid_key: wide fields do not fit between the halves and the tag");
  end

  // The module has no reset, so an unknown input before reset passes the
  // checks instead of failing them.
  always_comb begin
    a_wide_ip_v6 :
    assert final ((!(&o_key[KEY_W-1-:WIDE_TAG_W])
        || ((o_fn == SID_FN_IP) && (i_desc.l3_type == L3_IPV6))) !== 1'b0)
    else $error("hm_sid_key: wide key for function %0d on class %0d", o_fn, i_desc.l3_type);
    a_narrow_high_zero :
    assert final ((wide || (o_key[KEY_W-1:HALF_KEY_W] == '0)) !== 1'b0)
    else $error("hm_sid_key: narrow key with bits above the narrow width");
    a_narrow_fn_code :
    assert final ((wide || (o_key[FN_LSB+:2] == o_fn)) !== 1'b0)
    else $error("hm_sid_key: narrow key without its function code");
    a_off_empty :
    assert final (((o_fn != SID_FN_OFF) || (o_key == '0)) !== 1'b0)
    else $error("hm_sid_key: key built with the function off");
    a_unknown_port :
    assert final (((32'(i_desc.port) < NUM_PORTS) || ((o_fn == SID_FN_OFF) && !o_default_valid)) !== 1'b0)
    else $error("hm_sid_key: port %0d beyond the last port has a function", i_desc.port);
  end
`endif

endmodule
