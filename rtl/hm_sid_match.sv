// Key compare of the four way rows read for one lookup.
module hm_sid_match
  import hm_pkg::*;
(
    input sid_way_row_t i_row[SID_WAYS],
    input logic [SID_WAYS-1:0] i_row_ok,  // row was read and is not uncorrectable
    input logic [KEY_W-1:0] i_key,
    input logic [PORT_W-1:0] i_port,
    output logic [SID_WAYS-1:0] o_narrow,
    output logic [SID_WAYS/2-1:0] o_pair  // way pairs 0/1 and 2/3
);

  logic [HALF_KEY_W-1:0] key_low;
  logic [HALF_KEY_W-1:0] key_high;
  logic                  high_zero;
  logic [ NUM_PORTS-1:0] port_sel;
  logic [  SID_WAYS-1:0] row_live;
  logic [  SID_WAYS-1:0] port_ok;
  logic [  SID_WAYS-1:0] half_eq;

  assign key_low   = i_key[HALF_KEY_W-1:0];
  assign key_high  = i_key[KEY_W-1:HALF_KEY_W];
  assign high_zero = ~|key_high;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_sel[p] = (i_port == PORT_W'(p));
    end
  end

  // PER ROW
  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      row_live[w] = i_row_ok[w] && i_row[w].valid;
      port_ok[w]  = |(i_row[w].port_mask & port_sel);
      // An odd row holds the high key half when it is the upper half of a pair
      if (w % 2 == 1 && i_row[w].wide) begin
        half_eq[w] = (i_row[w].key_half == key_high);
      end else begin
        half_eq[w] = (i_row[w].key_half == key_low);
      end
    end
  end

  // NARROW ENTRIES
  always_comb begin
    for (int w = 0; w < SID_WAYS; w++) begin
      o_narrow[w] = row_live[w] && !i_row[w].wide && half_eq[w] && high_zero && port_ok[w];
    end
  end

  // WIDE PAIRS
  always_comb begin
    for (int p = 0; p < SID_WAYS / 2; p++) begin
      o_pair[p] = row_live[2*p] && row_live[2*p+1]
        && i_row[2*p].wide && i_row[2*p+1].wide
        && !i_row[2*p].upper && i_row[2*p+1].upper
        && (i_row[2*p].pair_tag == i_row[2*p+1].pair_tag)
        && half_eq[2*p] && half_eq[2*p+1]
        && port_ok[2*p];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The module has no reset, so an unknown input before reset passes the
  // checks instead of failing them.
  always_comb begin
    for (int p = 0; p < SID_WAYS / 2; p++) begin
      // A pair matches on its even way, holding the low half, with the same tag in both halves
      a_pair_shape :
      assert final ((!o_pair[p] || (i_row[2*p].wide && !i_row[2*p].upper && i_row[2*p+1].wide
          && i_row[2*p+1].upper && (i_row[2*p].pair_tag == i_row[2*p+1].pair_tag))) !== 1'b0)
      else $error("hm_sid_match: pair %0d matched without both halves", p);
      a_pair_key :
      assert final ((!o_pair[p] || ((i_row[2*p].key_half == key_low)
          && (i_row[2*p+1].key_half == key_high))) !== 1'b0)
      else $error("hm_sid_match: pair %0d matched with a wrong key half", p);
      a_pair_not_narrow :
      assert final ((!o_pair[p] || !(o_narrow[2*p] || o_narrow[2*p+1])) !== 1'b0)
      else $error("hm_sid_match: pair %0d also matched narrow", p);
    end
    for (int w = 0; w < SID_WAYS; w++) begin
      a_narrow_row :
      assert final ((!o_narrow[w] || (i_row_ok[w] && i_row[w].valid && !i_row[w].wide && high_zero
          && (i_row[w].key_half == key_low))) !== 1'b0)
      else $error("hm_sid_match: way %0d matched narrow on a wide key or row", w);
      a_port_known :
      assert final ((!o_narrow[w] || (32'(i_port) < NUM_PORTS && i_row[w].port_mask[i_port])) !== 1'b0)
      else $error("hm_sid_match: way %0d matched on a port outside its mask", w);
    end
  end
`endif

endmodule
