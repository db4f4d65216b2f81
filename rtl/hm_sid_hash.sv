// Row hash of a stream key, the low bits of a CRC-32 over the whole key.
module hm_sid_hash
  import hm_pkg::*;
#(
    parameter logic [31:0] POLY = 32'h04C1_1DB7,
    parameter int unsigned ROW_W = HASH_W
) (
    input  logic [KEY_W-1:0] i_key,
    output logic [ROW_W-1:0] o_row
);

  localparam int unsigned CRC_W = 32;

  // One CRC step with a zero input bit
  function automatic logic [CRC_W-1:0] shift_zero(logic [CRC_W-1:0] crc);
    return {crc[CRC_W-2:0], 1'b0} ^ (crc[CRC_W-1] ? POLY : '0);
  endfunction

  // The CRC is linear in the key. Key bit i enters i steps before the end,
  // so it adds shift_zero applied i times to POLY. Each row bit is therefore
  // one XOR tree over a fixed set of key bits, plus the share of the seed.
  function automatic logic [ROW_W-1:0][KEY_W-1:0] key_masks();
    logic [CRC_W-1:0]            column;
    logic [ROW_W-1:0][KEY_W-1:0] masks;
    column = POLY;
    masks  = '0;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      for (int unsigned j = 0; j < ROW_W; j++) begin
        masks[j][i] = column[j];
      end
      column = shift_zero(column);
    end
    return masks;
  endfunction

  function automatic logic [CRC_W-1:0] seed_share();
    logic [CRC_W-1:0] crc;
    crc = '1;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      crc = shift_zero(crc);
    end
    return crc;
  endfunction

  localparam logic [ROW_W-1:0][KEY_W-1:0] MASKS = key_masks();
  localparam logic [CRC_W-1:0] SEED = seed_share();

  for (genvar j = 0; j < ROW_W; j++) begin : g_bit
    assign o_row[j] = SEED[j] ^ (^(i_key & MASKS[j]));
  end

endmodule
