// ============================================================================
// lul_sequencer_formal.sv : retire bound and retire handshake of the sequencer
// ============================================================================

module lul_sequencer_formal
  import lul_pkg::*;
  import lul_sequencer_bound_pkg::*;
#(
    parameter bit Endcap = 1'b0,
    parameter int Part   = 0,
    parameter bit Lone   = 1'b0,

    localparam lul_cfg_t Cfg = Endcap ? LulCfgEndcap : LulCfgBarrel
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      refresh_i,
    input lul_cand_head_t            cand_head_i,
    input logic                      arrive_i,
    input logic [RecordsPerWord-1:0] record_parity_i,
    input logic                      bank_active_i,
    input logic                      lose_i,
    input logic                      extra_i,
    input lul_verdict_t              verdict_i,
    input logic                      retire_ready_i,
    input logic [    LayerWidth-1:0] layer_i
);

  // ==========================================================================
  // Bounds
  // ==========================================================================

  localparam logic [1:0] LastPass = (Cfg.copies > 1) ? 2'd0 : 2'd1;
  localparam logic [1:0] ThirdPass = 2'd2;

  localparam int unsigned StepBound     = step_bound(Cfg);
  localparam int unsigned EndBound      = end_bound(Cfg);
  localparam int unsigned ArrivalCycles = RecordWords;

  // property groups, one per run
  localparam int PartBound  = 0;
  localparam int PartLayer  = 1;
  localparam int PartStall  = 2;
  localparam int PartRetire = 3;
  localparam bit Stall      = Part == PartStall || Part == PartRetire;

  typedef logic [7:0] cycles_t;
  typedef logic [$clog2(QueueDepth+1)-1:0] count_t;
  typedef logic [QueueDepth-1:0] entry_mask_t;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic                            cand_pop;
  lul_record_read_t                record_read;
  lul_release_t                    release_entry;
  lul_issue_t                      issue;
  lul_x_vec_t                      x_vec;
  logic             [Slots-1:0][1:0] slot_gen;
  logic                            road_start_valid;
  logic                            road_start_slot;
  logic             [Slots-1:0]    verdict_due;
  lul_verdict_t                    verdict;
  lul_retire_t                     retire;
  logic                            retire_ready;
  logic             [Slots-1:0]    slot_busy;
  logic             [Slots-1:0]    slot_bank;
  logic                            input_error;
  lul_record_word_t                record_data;

  // Record data reach only x_o, so the records carry their parity bit alone.
  always_comb begin
    record_data = '0;
    for (int r = 0; r < RecordsPerWord; r++) record_data[r].parity = record_parity_i[r];
  end

  lul_sequencer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .refresh_i         (refresh_i),
      .cand_head_i       (cand_head_i),
      .cand_pop_o        (cand_pop),
      .record_read_o     (record_read),
      .record_data_i     (record_data),
      .release_o         (release_entry),
      .bank_active_i     (bank_active_i),
      .issue_o           (issue),
      .x_o               (x_vec),
      .slot_gen_o        (slot_gen),
      .road_start_valid_o(road_start_valid),
      .road_start_slot_o (road_start_slot),
      .verdict_i         (verdict),
      .verdict_due_o     (verdict_due),
      .retire_o          (retire),
      .retire_ready_i    (retire_ready),
      .slot_busy_o       (slot_busy),
      .slot_bank_o       (slot_bank),
      .input_error_o     (input_error)
  );

  logic started_q = 1'b0;
  logic check;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  assign check        = started_q && rst_ni;
  assign retire_ready = Stall ? retire_ready_i : 1'b1;

  // ==========================================================================
  // Candidate pool
  // ==========================================================================

  // The road builder writes a candidate as eight record words, one a cycle,
  // and the pool offers only entries that no slot holds. With Lone set it
  // offers a candidate only while both slots are free.
  entry_mask_t held_q;
  entry_mask_t pop_mask;
  entry_mask_t release_mask;
  count_t      waiting_q;
  count_t      held_count;
  logic [2:0]  arrival_gap_q;
  logic        arrive;

  assign pop_mask     = cand_pop ? entry_mask_t'(1) << cand_head_i.entry : '0;
  assign release_mask = release_entry.valid ? entry_mask_t'(1) << release_entry.entry : '0;
  assign held_count   = count_t'($countones(held_q));
  assign arrive       = arrive_i && arrival_gap_q == '0
                        && 32'(waiting_q) + 32'(held_count) < QueueDepth;

  always_comb begin
    assume (cand_head_i.valid == (waiting_q != '0));
    if (cand_head_i.valid) assume (!held_q[cand_head_i.entry]);
    if (Lone && cand_head_i.valid) assume (held_q == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      waiting_q     <= '0;
      arrival_gap_q <= '0;
    end else begin
      held_q    <= (held_q & ~release_mask) | pop_mask;
      waiting_q <= waiting_q + count_t'(arrive) - count_t'(cand_pop);
      if (arrive) arrival_gap_q <= 3'(ArrivalCycles - 1);
      else if (arrival_gap_q != '0) arrival_gap_q <= arrival_gap_q - 1'b1;
    end
  end

  // ==========================================================================
  // Datapath and fault manager
  // ==========================================================================

  // The verdict of a step or head comes five cycles after the last issue
  // cycle of its closing pass, and only while the slot keeps the generation
  // of that issue. Mismatch, parameter error and score are free. A free
  // lose_i drops a verdict that is due. A free extra_i gives a verdict in a
  // cycle in which none is due, for a free slot, as a repeated result of a
  // datapath copy would, and the sequencer must ignore it.
  typedef struct packed {
    logic                  valid;
    logic                  slot;
    logic [1:0]            gen;
    logic                  head;
    logic                  third;
    logic [LayerWidth-1:0] layer;
  } pending_t;

  pending_t pending_q[VerdictDelay];
  pending_t closing;
  pending_t due;
  logic     verdict_valid;
  logic     verdict_extra;

  always_comb begin
    closing.valid = issue.valid && (issue.tag.head || issue.tag.unit == '1)
                    && (issue.tag.pass == LastPass || issue.tag.pass == ThirdPass);
    closing.slot  = issue.tag.slot;
    closing.gen   = issue.tag.gen;
    closing.head  = issue.tag.head;
    closing.third = issue.tag.pass == ThirdPass;
    closing.layer = x_vec[3][4+:LayerWidth];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < VerdictDelay; i++) pending_q[i] <= '0;
    end else begin
      pending_q[0] <= closing;
      for (int i = 1; i < VerdictDelay; i++) pending_q[i] <= pending_q[i-1];
    end
  end

  assign due           = pending_q[VerdictDelay-1];
  assign verdict_valid = due.valid && due.gen == slot_gen[due.slot] && !lose_i;
  assign verdict_extra = extra_i && !(due.valid && due.gen == slot_gen[due.slot]);

  always_comb begin
    verdict       = verdict_i;
    verdict.valid = verdict_valid || verdict_extra;
    if (verdict_valid) begin
      verdict.slot = due.slot;
      verdict.head = due.head;
      if (verdict_i.corrected) assume (due.third && !verdict_i.mismatch);
    end
  end

  // ==========================================================================
  // Roads seen at the ports
  // ==========================================================================

  logic                  load       [Slots];
  logic                  release_of [Slots];
  logic                  commit     [Slots];
  logic                  busy_q     [Slots];
  logic [EntryWidth-1:0] entry_q    [Slots];
  lul_header_t           header_q   [Slots];
  logic                  in_mask_q  [Slots];
  logic                  stepped_q  [Slots];
  logic                  headed_q   [Slots];
  cycles_t               since_q    [Slots];
  cycles_t               after_q    [Slots];
  logic [LayerWidth-1:0] layer_q;

  // One layer, chosen freely at the first cycle, is followed in every road.
  always_ff @(posedge clk_i) begin
    if (!started_q) layer_q <= layer_i;
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      load[s]       = cand_pop && road_start_slot == 1'(s);
      release_of[s] = release_entry.valid && busy_q[s] && release_entry.entry == entry_q[s];
      commit[s]     = verdict_valid && due.slot == 1'(s) && !verdict.mismatch
                      && !verdict.param_error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        busy_q[s]    <= 1'b0;
        entry_q[s]   <= '0;
        header_q[s]  <= '0;
        in_mask_q[s] <= 1'b0;
        stepped_q[s] <= 1'b0;
        headed_q[s]  <= 1'b0;
        since_q[s]   <= '0;
        after_q[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (load[s]) begin
          busy_q[s]    <= 1'b1;
          entry_q[s]   <= cand_head_i.entry;
          header_q[s]  <= cand_head_i.header;
          in_mask_q[s] <= cand_head_i.header.mask[layer_q];
          stepped_q[s] <= 1'b0;
          headed_q[s]  <= 1'b0;
          since_q[s]   <= 8'd1;
          after_q[s]   <= '0;
        end else if (release_of[s]) begin
          busy_q[s]  <= 1'b0;
          since_q[s] <= '0;
        end else if (busy_q[s]) begin
          if (commit[s] && !due.head && due.layer == layer_q) stepped_q[s] <= 1'b1;
          if (commit[s] && due.head) headed_q[s] <= 1'b1;
          if (commit[s]) since_q[s] <= 8'd1;
          else if (since_q[s] != '1) since_q[s] <= since_q[s] + 1'b1;
          if (headed_q[s] && after_q[s] != '1) after_q[s] <= after_q[s] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic        retire_waiting_q;
  lul_retire_t retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_waiting_q <= 1'b0;
      retire_q         <= '0;
    end else begin
      retire_waiting_q <= retire.valid && !retire_ready;
      retire_q         <= retire;
    end
  end

  // Every load and release names a slot of its own, so a road retires once.
  always_comb begin
    if (check) begin
      p_pop_head : assert (!cand_pop || cand_head_i.valid);
      p_release_held : assert (!release_entry.valid || held_q[release_entry.entry]);
      p_release_ready : assert (release_entry.valid == (retire.valid && retire_ready));
      p_release_slot : assert (!release_entry.valid || release_of[0] || release_of[1]);
      p_slots_apart : assert (!busy_q[0] || !busy_q[1] || entry_q[0] != entry_q[1]);
      p_due_slot : assert (verdict_due[0] == (due.valid && due.slot == 1'b0
                                              && due.gen == slot_gen[0]));
      p_due_other : assert (verdict_due[1] == (due.valid && due.slot == 1'b1
                                               && due.gen == slot_gen[1]));
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic step_commit;
    logic step_tracked;
    logic head_commit;

    assign step_commit  = commit[s] && busy_q[s] && !due.head;
    assign step_tracked = step_commit && due.layer == layer_q;
    assign head_commit  = commit[s] && busy_q[s] && due.head;

    always_comb begin
      if (check) begin
        p_busy : assert (slot_busy[s] == busy_q[s]);
        p_load_free : assert (!load[s] || !busy_q[s] || release_of[s]);
      end
    end

    // retire fields of the loaded header
    if (Stall) begin : g_stall
      always_comb begin
        if (check) begin
          p_retire_header : assert (!release_of[s] ||
                                    (retire.road == header_q[s].road &&
                                     retire.crossing == header_q[s].crossing &&
                                     retire.hit_count == header_q[s].hit_count &&
                                     retire.config_error == header_q[s].config_error));
        end
      end
    end

    // With the output port ready, a road commits a step or its head at most
    // StepBound cycles after its load or its last commit, and leaves at
    // most RetireWait + 1 cycles after its head commit and at most EndBound
    // cycles after its last commit.
    if (Part == PartBound) begin : g_bound
      always_comb begin
        if (check) begin
          p_step_bound : assert (!(step_commit || head_commit) || 32'(since_q[s]) <= StepBound);
          p_end_bound : assert (!busy_q[s] || 32'(since_q[s]) <= EndBound);
          p_head_retire : assert (!headed_q[s] || !busy_q[s] || 32'(after_q[s]) <= RetireWait);
          p_head_once : assert (!head_commit || !headed_q[s]);
        end
      end
    end

    // With both slots loading and the output port free to stall, a road on
    // show is taken in the first ready cycle, and a finished road waits for
    // at most RetireWait ready cycles, while the other slot's retire is taken.
    if (Part == PartRetire) begin : g_retire
      logic [1:0] waited_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) waited_q <= '0;
        else if (!u_dut.slot_retire[s].valid || u_dut.retire_accept[s]) waited_q <= '0;
        else if (retire_ready && waited_q != '1) waited_q <= waited_q + 1'b1;
      end

      always_comb begin
        if (check) begin
          p_retire_wait : assert (32'(waited_q) <= RetireWait);
          p_retire_shown : assert (!u_dut.slot_retire[s].valid || retire.valid);
        end
      end
    end

    // A road commits a step only for a layer of its mask, and each at most once.
    if (Part == PartLayer) begin : g_layer
      always_comb begin
        if (check) begin
          p_layer_in_mask : assert (!step_tracked || in_mask_q[s]);
          p_layer_once : assert (!step_tracked || !stepped_q[s]);
        end
      end
    end
  end

  // A retire on show stays, unchanged, until it is taken.
  if (Stall) begin : g_stall
    always_comb begin
      if (check) begin
        p_retire_held : assert (!retire_waiting_q || (retire.valid && retire == retire_q));
      end
    end
  end

endmodule
