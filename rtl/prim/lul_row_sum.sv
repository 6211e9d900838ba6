// ============================================================================
// lul_row_sum.sv : sum of words by carry-save tree and prefix adder
// ============================================================================

module lul_row_sum #(
    parameter int unsigned Width = 32,
    parameter int unsigned Rows  = 3
) (
    input  logic [ Rows-1:0][Width-1:0] rows_i,
    output logic [Width-1:0]            sum_o
);

  // ==========================================================================
  // Carry-save tree
  // ==========================================================================

  logic [1:0][Width-1:0] pair;

  lul_row_csa #(
      .Width(Width),
      .Rows (Rows)
  ) u_csa (
      .rows_i(rows_i),
      .pair_o(pair)
  );

  // ==========================================================================
  // Prefix adder
  // ==========================================================================

  localparam int unsigned PrefixLevels = $clog2(Width);

  logic [Width-1:0] augend;
  logic [Width-1:0] addend;
  logic [Width-1:0] propagate;

  // Kogge-Stone, so the carry into every bit is ready after log2(Width) levels. The levels are
  // kept because synthesis otherwise folds the tree back into a carry chain wherever its
  // estimate of the layout shows time to spare.
  (* keep *)logic [Width-1:0] carry_generate [PrefixLevels+1]  /* verilator split_var */;
  (* keep *)logic [Width-1:0] carry_propagate[PrefixLevels+1]  /* verilator split_var */;

  assign augend             = pair[0];
  assign addend             = pair[1];
  assign propagate          = augend ^ addend;
  assign carry_generate[0]  = augend & addend;
  assign carry_propagate[0] = propagate;

  for (genvar level = 0; level < PrefixLevels; level++) begin : g_prefix
    localparam int unsigned Distance = 1 << level;

    assign carry_generate[level+1][Distance-1:0] = carry_generate[level][Distance-1:0];
    assign carry_propagate[level+1][Distance-1:0] = carry_propagate[level][Distance-1:0];
    assign carry_generate[level+1][Width-1:Distance] = carry_generate[level][Width-1:Distance]
        | (carry_propagate[level][Width-1:Distance] & carry_generate[level][Width-1-Distance:0]);
    assign carry_propagate[level+1][Width-1:Distance] = carry_propagate[level][Width-1:Distance]
        & carry_propagate[level][Width-1-Distance:0];
  end

  assign sum_o = propagate ^ {carry_generate[PrefixLevels][Width-2:0], 1'b0};

endmodule
