// ============================================================================
// lul_secded_dec.sv : Hsiao SECDED decoder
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

  logic [CheckWidth-1:0][DataWidth-1:0] row_mask;

  if (DataWidth == 64) begin : g_code_72_64
    assign row_mask = lul_pkg::SecdedRows64;
  end else if (DataWidth == 32) begin : g_code_39_32
    assign row_mask = lul_pkg::SecdedRows32;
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
