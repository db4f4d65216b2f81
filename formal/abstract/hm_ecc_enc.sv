// Stand-in SECDED encoder for the forwarding proofs: every check bit is zero.
module hm_ecc_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = hm_pkg::ecc_code_w(DATA_W)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [DATA_W-1:0] i_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CODE_W-1:0] o_code
);

  assign o_code = '0;

endmodule
