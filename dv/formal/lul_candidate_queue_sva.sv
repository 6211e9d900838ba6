// ============================================================================
// lul_candidate_queue_sva.sv : entry ownership and order of the pool
// ============================================================================

module lul_candidate_queue_sva
  import lul_pkg::*;
#(
    parameter  lul_cfg_t    Cfg            = LulCfgBarrel,
    parameter  type         cand_write_t   = lul_pkg::lul_cand_write_t,
    parameter  type         cand_head_t    = lul_pkg::lul_cand_head_t,
    parameter  type         release_t      = lul_pkg::lul_release_t,
    localparam int unsigned OccupancyWidth = $clog2(Cfg.queue_depth + 1)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input cand_write_t               cand_write_i,
    input cand_head_t                head_o,
    input logic                      pop_i,
    input release_t                  release_i,
    input logic                      overflow_o,
    input logic                      accepted_o,
    input logic [OccupancyWidth-1:0] occupancy_o,
    input logic                      head_double,
    input logic                      head_fix
);

  localparam int unsigned Entries = Cfg.queue_depth;

  typedef logic [Entries-1:0] mask_t;

  // Headers wait in a model queue in the order of their acceptance. Popped
  // entries are held until their release.
  lul_header_t model[$];
  lul_header_t model_head;
  mask_t       held_q;
  logic        filling_q;
  logic        pop;
  int          model_count;
  int          held_count;

  assign pop = pop_i && head_o.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
      held_q    <= '0;
      filling_q <= 1'b0;
    end else begin
      if (pop && model.size() != 0) void'(model.pop_front());
      if (accepted_o) model.push_back(cand_write_i.header);
      if (release_i.valid) held_q[release_i.entry] <= 1'b0;
      if (pop) held_q[head_o.entry] <= 1'b1;
      if (cand_write_i.valid && cand_write_i.first) filling_q <= !overflow_o;
      else if (accepted_o) filling_q <= 1'b0;
    end
  end

  always_comb begin
    model_count = model.size();
    model_head  = (model_count != 0) ? model[0] : head_o.header;
    held_count  = $countones(held_q);
  end

  // reset read as data in the disable condition, simulation only
  /* verilator lint_off SYNCASYNCNET */
  // A head with a single error is held back for the cycle of its rewrite.
  p_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_o.valid == (model_count != 0 && !head_fix))
  else $error("lul_candidate_queue_sva: head valid %0b with %0d waiting in %m", head_o.valid,
              model_count);

  // A header with a double error is let through, it fails its parity.
  p_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_o.valid && !head_double |-> head_o.header == model_head)
  else $error("lul_candidate_queue_sva: head is not the oldest waiting candidate in %m");

  p_head_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_o.valid |-> head_o.entry < Entries && !held_q[head_o.entry])
  else $error("lul_candidate_queue_sva: entry %0d offered while held in %m", head_o.entry);

  p_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i.valid |-> release_i.entry < Entries && held_q[release_i.entry])
  else $error("lul_candidate_queue_sva: entry %0d released without a pop in %m",
              release_i.entry);

  p_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(occupancy_o) == 32'(filling_q) + model_count + held_count)
  else $error("lul_candidate_queue_sva: occupancy %0d, model %0d filling, %0d waiting, %0d held in %m",
              occupancy_o, filling_q, model_count, held_count);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lul_candidate_queue lul_candidate_queue_sva #(
    .Cfg         (Cfg),
    .cand_write_t(cand_write_t),
    .cand_head_t (cand_head_t),
    .release_t   (release_t)
) u_candidate_queue_sva (
    .*
);
