// ============================================================================
// lul_fifo_sva.sv : order, count and depth checks of the FIFO
// ============================================================================

module lul_fifo_sva #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_i,
    input T                      data_i,
    input logic                  full_o,
    input logic                  pop_i,
    input T                      data_o,
    input logic                  empty_o,
    input logic [CountWidth-1:0] count_o
);

  // Every word is kept in a model queue, so each leaving word is checked and
  // not only two tracked ones as in the proof.
  T   model[$];
  T   model_head;
  int model_count;
  logic push;
  logic pop;

  assign pop  = pop_i && model_count != 0;
  assign push = push_i && (model_count != Depth || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (pop) void'(model.pop_front());
      if (push) model.push_back(data_i);
    end
  end

  always_comb begin
    model_count = model.size();
    model_head  = (model_count != 0) ? model[0] : data_o;
  end

  // reset read as data in the disable condition, simulation only
  /* verilator lint_off SYNCASYNCNET */
  p_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_o) == model_count && model_count <= Depth)
  else $error("lul_fifo_sva: count %0d, model holds %0d in %m", count_o, model_count);

  p_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      full_o == (model_count == Depth) && empty_o == (model_count == 0))
  else $error("lul_fifo_sva: flags disagree with the model in %m");

  p_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> data_o == model_head)
  else $error("lul_fifo_sva: word out of order, lost or duplicated in %m");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lul_fifo lul_fifo_sva #(
    .T    (T),
    .Depth(Depth)
) u_fifo_sva (
    .*
);
