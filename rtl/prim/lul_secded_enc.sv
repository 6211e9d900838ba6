// ============================================================================
// lul_secded_enc.sv : Hsiao SECDED encoder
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
    assign row_mask = lul_pkg::SecdedRows64;
  end else if (DataWidth == 32) begin : g_code_39_32
    assign row_mask = lul_pkg::SecdedRows32;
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
