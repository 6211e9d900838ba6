// ============================================================================
// lul_secded_dec.sv : Hsiao SECDED decoder, table from lul_secded_gen.py
// ============================================================================

module lul_secded_dec #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = (DataWidth == 64) ? 8 : 7,
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  // ==========================================================================
  // Check-bit rows
  // ==========================================================================

  // Same table as lul_secded_enc, both printed by lul_secded_gen.py.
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
    $error("lul_secded_dec: DataWidth must be 32 or 64");
  end

  // ==========================================================================
  // Syndrome and correction
  // ==========================================================================

  logic [ DataWidth-1:0] data;
  logic [CheckWidth-1:0] syndrome;
  logic [CheckWidth-1:0] column;
  logic [ DataWidth-1:0] flip;

  assign data = code_i[DataWidth-1:0];

  always_comb begin
    for (int r = 0; r < CheckWidth; r++) begin
      syndrome[r] = code_i[DataWidth+r] ^ (^(data & row_mask[r]));
    end

    flip = '0;
    for (int i = 0; i < DataWidth; i++) begin
      for (int r = 0; r < CheckWidth; r++) begin
        column[r] = row_mask[r][i];
      end
      flip[i] = (syndrome == column);
    end
  end

  // Odd syndromes that match no column come from three or more flipped bits
  // and are reported as uncorrectable.
  assign data_o   = data ^ flip;
  assign single_o = (|flip) || $onehot(syndrome);
  assign double_o = (syndrome != '0) && !single_o;

endmodule
