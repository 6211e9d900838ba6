// ============================================================================
// lul_fifo.sv : synchronous FIFO on flops
// ============================================================================

module lul_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 8,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  T                      data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output T                      data_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  T                      storage     [Depth];
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;
  logic                  pointer_clk;

  // ==========================================================================
  // Handshake
  // ==========================================================================

  // A push into a full FIFO is taken when the head leaves in the same cycle.
  assign pop     = pop_i && !empty_o;
  assign push    = push_i && (!full_o || pop);

  assign full_o  = (count_q == FullCount);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o  = storage[read_ptr_q];

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Each entry has its own gate and keeps its hold multiplexer, so an extra
  // edge from an upset gate latch reloads the entry with its own value.
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    logic entry_write;
    logic entry_clk;
    T     storage_q;

    assign entry_write = push && (write_ptr_q == PtrWidth'(e));

    lul_clock_gate u_clock_gate_entry (
        .clk_i        (clk_i),
        .enable_i     (entry_write),
        .test_enable_i(1'b0),
        .clk_o        (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (entry_write) storage_q <= data_i;
    end

    assign storage[e] = storage_q;
  end

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  lul_clock_gate u_clock_gate_pointer (
      .clk_i        (clk_i),
      .enable_i     (push || pop || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (pointer_clk)
  );

  always_ff @(posedge pointer_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge pointer_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge pointer_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && full_o |-> pop_i)
  else $error("lul_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("lul_fifo: pop while empty");

  a_pointers_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (empty_o || full_o) == (write_ptr_q == read_ptr_q))
  else $error("lul_fifo: pointers disagree with the count");
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
