// ============================================================================
// lul_row_csa.sv : carry-save tree reducing words to two
// ============================================================================

module lul_row_csa #(
    parameter int unsigned Width = 32,
    parameter int unsigned Rows  = 3
) (
    input  logic [Rows-1:0][Width-1:0] rows_i,
    output logic [     1:0][Width-1:0] pair_o
);

  // Each level of full adders turns three rows into two.
  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count = Rows;
    for (int unsigned n = 0; n < level; n++) count = count - count / 3;
    return count;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned count = Rows;
    int unsigned levels = 0;
    while (count > 2) begin
      count = count - count / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = tree_levels();

  // Each level reads the one before it, which Verilator sees only once the array is split.
  logic [Width-1:0] tree[Levels+1][Rows]  /* verilator split_var */;

  for (genvar r = 0; r < Rows; r++) begin : g_input
    assign tree[0][r] = rows_i[r];
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Count = rows_at(level);
    localparam int unsigned Groups = Count / 3;

    for (genvar k = 0; k < Groups; k++) begin : g_adder
      logic [Width-1:0] a;
      logic [Width-1:0] b;
      logic [Width-1:0] c;
      logic [Width-2:0] majority;

      assign a = tree[level][3*k];
      assign b = tree[level][3*k+1];
      assign c = tree[level][3*k+2];
      assign majority = (a[Width-2:0] & b[Width-2:0]) | (a[Width-2:0] & c[Width-2:0])
                      | (b[Width-2:0] & c[Width-2:0]);
      assign tree[level+1][2*k] = a ^ b ^ c;
      assign tree[level+1][2*k+1] = {majority, 1'b0};
    end

    for (genvar k = 3 * Groups; k < Count; k++) begin : g_pass
      assign tree[level+1][k-Groups] = tree[level][k];
    end

    for (genvar k = Count - Groups; k < Rows; k++) begin : g_unused
      assign tree[level+1][k] = '0;
    end
  end

  assign pair_o[0] = tree[Levels][0];
  assign pair_o[1] = (Rows > 1) ? tree[Levels][1] : '0;

endmodule
