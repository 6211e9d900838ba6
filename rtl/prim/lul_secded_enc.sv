// ============================================================================
// lul_secded_enc.sv : Hsiao SECDED encoder, table from lul_secded_gen.py
// ============================================================================

module lul_secded_enc #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = (DataWidth == 64) ? 8 : 7,
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  // ==========================================================================
  // Check-bit rows
  // ==========================================================================

  logic [CheckWidth-1:0][DataWidth-1:0] row_mask;

  if (DataWidth == 64) begin : g_code_72_64
    assign row_mask = {
      64'hdaa29295152494a4,
      64'hd6950b22a292a494,
      64'hb654644c54945292,
      64'hb52954928a499252,
      64'had4a8a315252494a,
      64'h6d923146292a4a49,
      64'h6b25494945492529,
      64'h5b48a4a8a8a52925
    };
  end else if (DataWidth == 32) begin : g_code_39_32
    assign row_mask = {
      32'h3254ca54,
      32'h49932952,
      32'ha62ca54a,
      32'h995294aa,
      32'h64ca5329,
      32'h53294ca5,
      32'h8ca53295
    };
  end else begin : g_unsupported
    $error("lul_secded_enc: DataWidth must be 32 or 64");
  end

  // ==========================================================================
  // Encode
  // ==========================================================================

  logic [CheckWidth-1:0] check;

  always_comb begin
    for (int r = 0; r < CheckWidth; r++) begin
      check[r] = ^(data_i & row_mask[r]);
    end
  end

  assign code_o = {check, data_i};

endmodule
