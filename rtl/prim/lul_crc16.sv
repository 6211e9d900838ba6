// ============================================================================
// lul_crc16.sv : CRC-16/CCITT-FALSE update over eight bytes
// ============================================================================

module lul_crc16 (
    input  logic [15:0] crc_i,
    input  logic [63:0] data_i,
    output logic [15:0] crc_o
);

  localparam int unsigned Bytes = 8;
  localparam logic [15:0] Polynomial = 16'h1021;

  logic [15:0] crc;
  logic        feedback;

  // Byte 0 sits in data_i[7:0] and each byte enters MSB first.
  always_comb begin
    crc      = crc_i;
    feedback = 1'b0;
    for (int b = 0; b < Bytes; b++) begin
      for (int i = 7; i >= 0; i--) begin
        feedback = crc[15] ^ data_i[8*b+i];
        crc      = {crc[14:0], 1'b0} ^ (feedback ? Polynomial : 16'h0000);
      end
    end
  end

  assign crc_o = crc;

endmodule
