// ============================================================================
// lul_ingest_layer_sva.sv : elastic FIFO checks of one ingest layer
// ============================================================================

module lul_ingest_layer_sva #(
    parameter  int unsigned Depth      = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    entry_valid_q,
    input lul_pkg::lul_hit_t       entry_hit_q,
    input logic                    close_i,
    input logic                    flush_i,
    input logic                    clear_i,
    input logic [CountWidth-1:0]   kept,
    input logic                    hit_valid_o,
    input lul_pkg::lul_event_hit_t hit_o,
    input logic                    draining_o,
    input logic                    late_o,
    input logic                    order_o,
    input logic                    overflow_o,
    input logic                    discard_o,
    input logic                    ecc_error_o,
    input logic                    push,
    input logic                    pop,
    input logic [CountWidth-1:0]   count,
    input lul_pkg::lul_hit_t       head_hit,
    input logic                    head_double,
    input logic [lul_pkg::HitCodeBits-1:0] head_code_q,
    input logic                    head_load,
    input logic                    head_write_back
);

  // Every taken hit is kept in a model queue, so each leaving head is
  // checked and not only two tracked ones as in the proof. The hits are
  // judged from the entry register, a cycle after the ports.
  lul_pkg::lul_hit_t       model[$];
  lul_pkg::lul_hit_t       model_head;
  lul_pkg::lul_event_hit_t sent;
  int                      model_count;
  logic                    push_seen;
  logic                    pop_seen;

  // A head word that changed without a load was deposited by the testbench,
  // so that head is left out of the data check until it leaves.
  logic [lul_pkg::HitCodeBits-1:0] head_code_last_q;
  logic                            loaded_q;
  logic                            deposit;
  logic                            deposited_q;

  assign deposit = !loaded_q && head_code_q != head_code_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deposited_q <= 1'b0;
    end else if (pop) begin
      deposited_q <= 1'b0;
    end else if (deposit) begin
      deposited_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    head_code_last_q <= head_code_q;
    loaded_q         <= head_load || head_write_back;
  end

  assign push_seen = entry_valid_q && !late_o && !order_o && !overflow_o && !(clear_i && !flush_i);
  assign pop_seen  = draining_o || (close_i && (hit_valid_o || discard_o || ecc_error_o));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (pop_seen && model.size() != 0) void'(model.pop_front());
      if (push_seen) model.push_back(entry_hit_q);
      if (clear_i && !flush_i) while (model.size() > 32'(kept)) void'(model.pop_back());
    end
  end

  always_comb begin
    model_count  = model.size();
    model_head   = (model_count != 0) ? model[0] : head_hit;
    sent         = '0;
    sent.straw   = model_head.straw;
    sent.drift   = model_head.drift;
    sent.tot     = model_head.tot;
    sent.ht      = model_head.ht;
    sent.parity  = ^{sent.straw, sent.drift, sent.tot, sent.ht};
  end

  // reset read as data in the disable condition, simulation only
  /* verilator lint_off SYNCASYNCNET */
  p_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_seen == push)
  else $error("lul_ingest_layer_sva: drop pulses disagree with the push in %m");

  p_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_seen == pop)
  else $error("lul_ingest_layer_sva: pop without a pulse, or a pulse without a pop in %m");

  p_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count) == model_count && model_count <= Depth)
  else $error("lul_ingest_layer_sva: count %0d, model holds %0d in %m", count, model_count);

  // A deposited double-bit error changes the head, and is flagged instead.
  p_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> model_count != 0 && (head_double || deposit || deposited_q || head_hit == model_head))
  else $error("lul_ingest_layer_sva: hit out of order, lost or duplicated in %m");

  p_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_i && hit_valid_o && !deposit && !deposited_q |-> hit_o == sent)
  else $error("lul_ingest_layer_sva: event hit differs from the taken hit in %m");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lul_ingest_layer lul_ingest_layer_sva #(
    .Depth(Depth)
) u_ingest_layer_sva (
    .*
);
