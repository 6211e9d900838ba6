// ============================================================================
// lul_tmr_reg_formal.sv : TMR register harness with single-copy upsets
// ============================================================================

module lul_tmr_reg_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       enable_i,
    input logic       refresh_i,
    input logic [3:0] d_i,
    input logic       upset_i,
    input logic [1:0] upset_copy_i
);

  localparam logic [3:0] ResetValue = 4'b1010;

  logic [3:0] q;

  lul_tmr_reg #(
      .T         (logic [3:0]),
      .ResetValue(ResetValue)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable_i),
      .refresh_i(refresh_i),
      .d_i      (d_i),
      .q_o      (q)
  );

  // ==========================================================================
  // Upsets
  // ==========================================================================

  // The proof script loads an arbitrary value into copy N at every edge at
  // which upset_N is high.
  logic [2:0] upset;
  logic [2:0] dirty_q;

  assign upset[0] = upset_i && (upset_copy_i == 2'd0);
  assign upset[1] = upset_i && (upset_copy_i == 2'd1);
  assign upset[2] = upset_i && (upset_copy_i == 2'd2);

  wire upset_0 = upset[0];
  wire upset_1 = upset[1];
  wire upset_2 = upset[2];

  // A copy is dirty from its upset until a load or refresh without an upset
  // in that cycle. Only a dirty copy or a clean design may be hit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dirty_q <= '0;
    else if (enable_i || refresh_i) dirty_q <= upset;
    else dirty_q <= dirty_q | upset;
  end

  always_comb begin
    if (rst_ni) assume (!upset_i || dirty_q == '0 || (dirty_q & upset) != '0);
    if (!rst_ni) assume (!upset_i);
  end

  // ==========================================================================
  // Reference
  // ==========================================================================

  logic [3:0] reference_q;
  logic       started_q = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reference_q <= ResetValue;
    else if (enable_i) reference_q <= d_i;
  end

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A copy that is not dirty holds the reference, which also shows that a
  // refresh restores every copy.
  always_comb begin
    if (started_q && rst_ni) begin
      p_output : assert (q == reference_q);
      p_copy_0 : assert (dirty_q[0] || u_dut.copy_q[0] == reference_q);
      p_copy_1 : assert (dirty_q[1] || u_dut.copy_q[1] == reference_q);
      p_copy_2 : assert (dirty_q[2] || u_dut.copy_q[2] == reference_q);
      p_one_dirty : assert ((dirty_q & (dirty_q - 3'd1)) == 3'd0);
    end
  end

endmodule
