// ============================================================================
// lul_ram_1r1w.sv : one-read one-write RAM, SG13G2 macros or flops
// ============================================================================

module lul_ram_1r1w #(
    parameter int unsigned Width = 52,
    parameter int unsigned Depth = 128,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o
);

  localparam int unsigned Bits = Width * Depth;
  localparam int unsigned BehaviouralLimit = 4096;

`ifdef LUL_SRAM_MACROS
  localparam bit MacrosAvailable = 1'b1;
`else
  localparam bit MacrosAvailable = 1'b0;
`endif
  localparam bit UseMacros = MacrosAvailable && (Bits > BehaviouralLimit);

  if (UseMacros) begin : g_macro

    // ========================================================================
    // Macro tiles
    // ========================================================================

    localparam int unsigned MacroWidth = 32;
    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroAddrWidth = 8;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam int unsigned PaddedAddrWidth = MacroAddrWidth + RowWidth;

    logic [PaddedAddrWidth-1:0] write_addr;
    logic [PaddedAddrWidth-1:0] read_addr;
    logic [    PaddedWidth-1:0] write_data;
    logic [    PaddedWidth-1:0] row_data   [Rows];
    logic [       RowWidth-1:0] read_row_q;

    assign write_addr = PaddedAddrWidth'(write_addr_i);
    assign read_addr  = PaddedAddrWidth'(read_addr_i);
    assign write_data = PaddedWidth'(write_data_i);

    // Port A writes and port B reads. Each tile keeps its output until its
    // next read, so the row of the last read selects the output.
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write_row;
      logic read_row;

      assign write_row = write_i && (write_addr[PaddedAddrWidth-1:MacroAddrWidth] == RowWidth'(r));
      assign read_row  = read_i && (read_addr[PaddedAddrWidth-1:MacroAddrWidth] == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        // Port A only writes, so its data output is left open.
        /* verilator lint_off PINCONNECTEMPTY */
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
            .A_CLK      (clk_i),
            .A_MEN      (write_row),
            .A_WEN      (write_row),
            .A_REN      (1'b0),
            .A_ADDR     (write_addr[MacroAddrWidth-1:0]),
            .A_DIN      (write_data[c*MacroWidth+:MacroWidth]),
            .A_DLY      (1'b1),
            .A_DOUT     (),
            .A_BM       ({MacroWidth{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk_i),
            .B_MEN      (read_row),
            .B_WEN      (1'b0),
            .B_REN      (read_row),
            .B_ADDR     (read_addr[MacroAddrWidth-1:0]),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (row_data[r][c*MacroWidth+:MacroWidth]),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
        /* verilator lint_on PINCONNECTEMPTY */
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) read_row_q <= read_addr[PaddedAddrWidth-1:MacroAddrWidth];
    end

    assign read_data_o = row_data[read_row_q][Width-1:0];

  end else begin : g_flops

    // ========================================================================
    // Behavioural array
    // ========================================================================

    logic [Width-1:0] memory_q   [Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_i) memory_q[write_addr_i] <= write_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (read_i) read_data_q <= memory_q[read_addr_i];
    end

    assign read_data_o = read_data_q;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // A read of the address being written is undefined in the macros, so it is
  // refused here for both builds.
  a_no_collision :
  assert property (@(posedge clk_i) (write_i === 1'b1) && (read_i === 1'b1)
      |-> write_addr_i != read_addr_i)
  else $error("lul_ram_1r1w: read and write of the same address");
`endif
  // verilator coverage_on

endmodule
