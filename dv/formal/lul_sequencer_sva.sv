// ============================================================================
// lul_sequencer_sva.sv : retire bound and retire handshake of the sequencer
// ============================================================================

module lul_sequencer_sva
  import lul_pkg::*;
  import lul_sequencer_bound_pkg::*;
#(
    parameter lul_cfg_t Cfg         = LulCfgBarrel,
    parameter type      cand_head_t = lul_pkg::lul_cand_head_t,
    parameter type      release_t   = lul_pkg::lul_release_t,
    parameter type      issue_t     = lul_pkg::lul_issue_t,
    parameter type      verdict_t   = lul_pkg::lul_verdict_t,
    parameter type      retire_t    = lul_pkg::lul_retire_t
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input cand_head_t            cand_head_i,
    input logic                  cand_pop_o,
    input release_t              release_o,
    input issue_t                issue_o,
    input lul_x_vec_t            x_o,
    input logic [Slots-1:0][1:0] slot_gen_o,
    input logic                  road_start_slot_o,
    input verdict_t              verdict_i,
    input retire_t               retire_o,
    input logic                  retire_ready_i,
    input logic [Slots-1:0]      slot_busy_o
);

  // ==========================================================================
  // Bounds
  // ==========================================================================

  localparam logic [1:0] LastPass = (Cfg.copies > 1) ? 2'd0 : 2'd1;
  localparam logic [1:0] ThirdPass = 2'd2;

  localparam int unsigned StepBound = step_bound(Cfg);
  localparam int unsigned EndBound  = end_bound(Cfg);

  // ==========================================================================
  // Closing issues and their verdicts
  // ==========================================================================

  typedef struct packed {
    logic                  valid;
    logic                  slot;
    logic [1:0]            gen;
    logic                  head;
    logic [LayerWidth-1:0] layer;
  } closing_t;

  closing_t closing;
  closing_t closing_q[VerdictDelay];
  closing_t due;

  always_comb begin
    closing.valid = issue_o.valid && (issue_o.tag.head || issue_o.tag.unit == '1)
                    && (issue_o.tag.pass == LastPass || issue_o.tag.pass == ThirdPass);
    closing.slot  = issue_o.tag.slot;
    closing.gen   = issue_o.tag.gen;
    closing.head  = issue_o.tag.head;
    closing.layer = x_o[3][4+:LayerWidth];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < VerdictDelay; i++) closing_q[i] <= '0;
    end else begin
      closing_q[0] <= closing;
      for (int i = 1; i < VerdictDelay; i++) closing_q[i] <= closing_q[i-1];
    end
  end

  assign due = closing_q[VerdictDelay-1];

  // ==========================================================================
  // Roads seen at the ports
  // ==========================================================================

  // The counters skip cycles in which the output port holds a retire back,
  // so the bounds apply as if the port were ready.
  logic [QueueDepth-1:0] held_q;
  logic                  stall;
  logic                  load       [Slots];
  logic                  release_of [Slots];
  logic                  commit     [Slots];
  logic                  busy_q     [Slots];
  logic [EntryWidth-1:0] entry_q    [Slots];
  lul_header_t           header_q   [Slots];
  logic [Layers-1:0]     stepped_q  [Slots];
  logic                  headed_q   [Slots];
  int unsigned           since_q    [Slots];
  int unsigned           after_q    [Slots];

  assign stall = retire_o.valid && !retire_ready_i;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      load[s]       = cand_pop_o && road_start_slot_o == 1'(s);
      release_of[s] = release_o.valid && busy_q[s] && release_o.entry == entry_q[s];
      commit[s]     = verdict_i.valid && verdict_i.slot == 1'(s) && !verdict_i.mismatch
                      && !verdict_i.param_error && busy_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      for (int s = 0; s < Slots; s++) begin
        busy_q[s]    <= 1'b0;
        entry_q[s]   <= '0;
        header_q[s]  <= '0;
        stepped_q[s] <= '0;
        headed_q[s]  <= 1'b0;
        since_q[s]   <= 0;
        after_q[s]   <= 0;
      end
    end else begin
      if (release_o.valid) held_q[release_o.entry] <= 1'b0;
      if (cand_pop_o) held_q[cand_head_i.entry] <= 1'b1;

      for (int s = 0; s < Slots; s++) begin
        if (load[s]) begin
          busy_q[s]    <= 1'b1;
          entry_q[s]   <= cand_head_i.entry;
          header_q[s]  <= cand_head_i.header;
          stepped_q[s] <= '0;
          headed_q[s]  <= 1'b0;
          since_q[s]   <= 1;
          after_q[s]   <= 0;
        end else if (release_of[s]) begin
          busy_q[s] <= 1'b0;
        end else if (busy_q[s]) begin
          if (commit[s] && !due.head) stepped_q[s][due.layer] <= 1'b1;
          if (commit[s] && due.head) headed_q[s] <= 1'b1;
          if (commit[s]) since_q[s] <= 1;
          else if (!stall) since_q[s] <= since_q[s] + 1;
          if (headed_q[s] && !stall) after_q[s] <= after_q[s] + 1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // reset read as data in the disable condition, simulation only
  /* verilator lint_off SYNCASYNCNET */
  p_verdict_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      verdict_i.valid |-> due.valid && due.slot == verdict_i.slot && due.head == verdict_i.head)
  else $error("lul_sequencer_sva: verdict for slot %0d without a closing issue five cycles before in %m",
              verdict_i.slot);

  p_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_o.valid |-> held_q[release_o.entry] && (release_of[0] || release_of[1]))
  else $error("lul_sequencer_sva: entry %0d released without a road in %m", release_o.entry);

  p_release_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_o.valid == (retire_o.valid && retire_ready_i))
  else $error("lul_sequencer_sva: release and retire handshake differ in %m");

  p_retire_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stall |=> retire_o.valid && $stable(retire_o))
  else $error("lul_sequencer_sva: retire changed before it was taken in %m");

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    p_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_busy_o[s] == busy_q[s])
    else $error("lul_sequencer_sva: slot %0d busy %0b, expected %0b in %m", s, slot_busy_o[s],
                busy_q[s]);

    p_load_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load[s] |-> !busy_q[s] || release_of[s])
    else $error("lul_sequencer_sva: slot %0d loaded before its retire in %m", s);

    p_retire_header :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_of[s] |-> retire_o.road == header_q[s].road
                          && retire_o.crossing == header_q[s].crossing
                          && retire_o.hit_count == header_q[s].hit_count
                          && retire_o.config_error == header_q[s].config_error)
    else $error("lul_sequencer_sva: slot %0d retired road %0d, loaded %0d in %m", s,
                retire_o.road, header_q[s].road);

    p_step_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit[s] |-> since_q[s] <= StepBound)
    else $error("lul_sequencer_sva: slot %0d committed %0d cycles after its last commit in %m", s,
                $sampled(since_q[s]));

    p_end_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[s] |-> since_q[s] <= EndBound)
    else $error("lul_sequencer_sva: slot %0d retired no road %0d cycles after its last commit in %m",
                s, $sampled(since_q[s]));

    p_head_retire :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_q[s] && headed_q[s] |-> after_q[s] <= RetireWait)
    else $error("lul_sequencer_sva: slot %0d not retired %0d cycles after its head in %m", s,
                $sampled(after_q[s]));

    p_layer_in_mask :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit[s] && !due.head |-> header_q[s].mask[due.layer])
    else $error("lul_sequencer_sva: slot %0d stepped layer %0d outside its mask in %m", s,
                $sampled(due.layer));

    p_layer_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit[s] && !due.head |-> !stepped_q[s][due.layer])
    else $error("lul_sequencer_sva: slot %0d stepped layer %0d twice in %m", s,
                $sampled(due.layer));

    p_head_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit[s] && due.head |-> !headed_q[s])
    else $error("lul_sequencer_sva: slot %0d committed its head twice in %m", s);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lul_sequencer lul_sequencer_sva #(
    .Cfg        (Cfg),
    .cand_head_t(cand_head_t),
    .release_t  (release_t),
    .issue_t    (issue_t),
    .verdict_t  (verdict_t),
    .retire_t   (retire_t)
) u_sequencer_sva (
    .*
);
