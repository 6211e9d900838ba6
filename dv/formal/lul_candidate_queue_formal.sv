// ============================================================================
// lul_candidate_queue_formal.sv : candidate pool harness, eight entries
// ============================================================================

module lul_candidate_queue_formal
  import lul_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  refresh_i,
    input logic                  write_i,
    input lul_record_word_t      records_i,
    input lul_header_t           header_i,
    input logic                  pop_i,
    input logic                  read_i,
    input logic [EntryWidth-1:0] read_entry_i,
    input logic                  release_i,
    input logic [EntryWidth-1:0] release_entry_i,
    input logic                  track_i
);

  localparam lul_cfg_t Cfg = '{
      copies: 2,
      layers: 32,
      roads: 64,
      queue_depth: 8,
      elastic_depth: 8,
      output_depth: 4,
      refresh_ticks: 256
  };
  localparam int unsigned Entries = Cfg.queue_depth;
  localparam int unsigned OccupancyWidth = $clog2(Entries + 1);
  localparam int unsigned WordWidth = $clog2(RecordWords);
  localparam int unsigned IndexWidth = $clog2(Entries);

  typedef logic [Entries-1:0] mask_t;
  typedef logic [OccupancyWidth-1:0] count_t;

  typedef enum logic [1:0] {
    Idle    = 2'd0,
    Waiting = 2'd1,
    Held    = 2'd2,
    Gone    = 2'd3
  } track_e;

  lul_cand_write_t  cand_write;
  lul_cand_head_t   head;
  lul_record_read_t record_read;
  lul_release_t     release_entry;
  lul_record_word_t record_data;
  logic             overflow;
  logic             accepted;
  logic             loss;
  count_t           occupancy;

  // ==========================================================================
  // Writer and reader
  // ==========================================================================

  // The road builder sends words 0 to 7 of a candidate in order, with gaps.
  logic [WordWidth-1:0] word_q;
  logic                 started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) word_q <= '0;
    else if (write_i) word_q <= word_q + 1'b1;
  end

  always_comb begin
    cand_write         = '0;
    cand_write.valid   = write_i;
    cand_write.first   = (word_q == '0);
    cand_write.last    = (word_q == WordWidth'(RecordWords - 1));
    cand_write.word    = word_q;
    cand_write.records = records_i;
    cand_write.header  = header_i;
  end

  assign record_read.valid = read_i;
  assign record_read.entry = read_entry_i;
  assign record_read.word  = '0;

  // The sequencer releases only entries it has popped and not yet released.
  mask_t held_q;
  mask_t pop_mask;
  mask_t release_mask;
  logic  pop;

  assign pop          = pop_i && head.valid;
  assign pop_mask     = pop ? mask_t'(1) << head.entry : '0;
  assign release_mask = release_i ? mask_t'(1) << release_entry_i : '0;

  assign release_entry.valid = release_i;
  assign release_entry.entry = release_entry_i;

  always_comb begin
    if (release_i) assume (release_entry_i < EntryWidth'(Entries) && held_q[release_entry_i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else held_q <= (held_q & ~release_mask) | pop_mask;
  end

  lul_candidate_queue #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .refresh_i    (refresh_i),
      .cand_write_i (cand_write),
      .head_o       (head),
      .pop_i        (pop_i),
      .record_read_i(record_read),
      .record_data_o(record_data),
      .release_i    (release_entry),
      .overflow_o   (overflow),
      .accepted_o   (accepted),
      .loss_o       (loss),
      .occupancy_o  (occupancy)
  );

  // ==========================================================================
  // Candidates seen at the ports
  // ==========================================================================

  // A candidate fills from a first word without overflow until its last.
  logic   filling_q;
  count_t waiting_q;
  count_t held_count;
  count_t ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) filling_q <= 1'b0;
    else if (write_i && cand_write.first) filling_q <= !overflow;
    else if (accepted) filling_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) waiting_q <= '0;
    else waiting_q <= waiting_q + count_t'(accepted) - count_t'(pop);
  end

  always_comb begin
    held_count = '0;
    for (int e = 0; e < Entries; e++) held_count = held_count + count_t'(held_q[e]);
  end

  assign ahead = waiting_q - count_t'(pop);

  // ==========================================================================
  // Tracked candidates
  // ==========================================================================

  // The first acceptance with track_i high picks candidate A, a later one B.
  // Each is known by the entry it was written to and by its header.
  track_e                state_a_q;
  track_e                state_b_q;
  lul_header_t           header_a_q;
  lul_header_t           header_b_q;
  logic [EntryWidth-1:0] entry_a_q;
  logic [EntryWidth-1:0] entry_b_q;
  count_t                ahead_a_q;
  count_t                ahead_b_q;
  logic                  take_a;
  logic                  take_b;
  logic                  pop_a;
  logic                  pop_b;

  assign take_a = accepted && track_i && state_a_q == Idle;
  assign take_b = accepted && track_i && state_a_q != Idle && state_b_q == Idle;
  assign pop_a  = pop && state_a_q == Waiting && ahead_a_q == '0;
  assign pop_b  = pop && state_b_q == Waiting && ahead_b_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_a_q  <= Idle;
      state_b_q  <= Idle;
      header_a_q <= '0;
      header_b_q <= '0;
      entry_a_q  <= '0;
      entry_b_q  <= '0;
      ahead_a_q  <= '0;
      ahead_b_q  <= '0;
    end else begin
      if (take_a) begin
        state_a_q  <= Waiting;
        entry_a_q  <= u_dut.fill_q.entry;
        header_a_q <= header_i;
        ahead_a_q <= ahead;
      end else if (pop_a) begin
        state_a_q <= Held;
      end else if (pop && state_a_q == Waiting) begin
        ahead_a_q <= ahead_a_q - 1'b1;
      end else if (state_a_q == Held && release_i && release_entry_i == entry_a_q) begin
        state_a_q <= Gone;
      end

      if (take_b) begin
        state_b_q  <= Waiting;
        entry_b_q  <= u_dut.fill_q.entry;
        header_b_q <= header_i;
        ahead_b_q <= ahead;
      end else if (pop_b) begin
        state_b_q <= Held;
      end else if (pop && state_b_q == Waiting) begin
        ahead_b_q <= ahead_b_q - 1'b1;
      end else if (state_b_q == Held && release_i && release_entry_i == entry_b_q) begin
        state_b_q <= Gone;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Stored headers are the code words of the tracked headers, check bits
  // above the header.
  localparam int unsigned HeaderBits = $bits(lul_header_t);

  logic [CodeBits-1:0] encoded_a;
  logic [CodeBits-1:0] encoded_b;
  logic [CodeBits-DataBits+HeaderBits-1:0] code_a;
  logic [CodeBits-DataBits+HeaderBits-1:0] code_b;

  lul_secded_enc #(
      .DataWidth(DataBits)
  ) u_enc_a (
      .data_i(DataBits'(header_a_q)),
      .code_o(encoded_a)
  );

  lul_secded_enc #(
      .DataWidth(DataBits)
  ) u_enc_b (
      .data_i(DataBits'(header_b_q)),
      .code_o(encoded_b)
  );

  assign code_a = {encoded_a[CodeBits-1:DataBits], header_a_q};
  assign code_b = {encoded_b[CodeBits-1:DataBits], header_b_q};

  // Busy entries are exactly the candidate being filled, the waiting ones
  // and the held ones, and no entry is in two of these sets.
  mask_t fill_mask;
  mask_t waiting_mask;
  logic  waiting_distinct;

  always_comb begin
    fill_mask = u_dut.fill_q.active ? mask_t'(1) << u_dut.fill_q.entry : '0;
    waiting_mask = '0;
    waiting_distinct = 1'b1;
    for (int p = 0; p < Entries; p++) begin
      if (OccupancyWidth'(p) < u_dut.waiting_q.count) begin
        if (waiting_mask[u_dut.waiting_q.entry[p][IndexWidth-1:0]]) waiting_distinct = 1'b0;
        waiting_mask[u_dut.waiting_q.entry[p][IndexWidth-1:0]] = 1'b1;
        if (u_dut.waiting_q.entry[p] >= EntryWidth'(Entries)) waiting_distinct = 1'b0;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      p_fill : assert (u_dut.fill_q.active == filling_q && u_dut.fill_q.entry < EntryWidth'(Entries));
      p_waiting : assert (u_dut.waiting_q.count == waiting_q);
      p_waiting_distinct : assert (waiting_distinct);
      p_disjoint : assert ((fill_mask & waiting_mask) == '0 && (fill_mask & held_q) == '0 &&
                           (waiting_mask & held_q) == '0);
      p_busy : assert (u_dut.busy_q == (fill_mask | waiting_mask | held_q));
      p_occupancy : assert (occupancy == count_t'(filling_q) + waiting_q + held_count);
      p_head_free : assert (!pop || !held_q[head.entry[IndexWidth-1:0]] && head.entry < EntryWidth'(Entries));
      p_entry_a : assert (!pop_a || head.entry == entry_a_q);
      p_header_a : assert (!pop_a || head.header == header_a_q);
      p_header_b : assert (!pop_b || head.header == header_b_q);
      p_header_stored_a : assert (state_a_q != Waiting ||
                                  u_dut.header_q[entry_a_q[IndexWidth-1:0]] == code_a);
      p_header_stored_b : assert (state_b_q != Waiting ||
                                  u_dut.header_q[entry_b_q[IndexWidth-1:0]] == code_b);
      p_entry_b : assert (!pop_b || head.entry == entry_b_q);
      p_ahead_a : assert (state_a_q != Waiting || ahead_a_q < waiting_q);
      p_ahead_b : assert (state_b_q != Waiting || ahead_b_q < waiting_q);
      p_pair : assert (state_b_q == Idle || state_a_q != Idle);
      p_order : assert (state_a_q != Waiting || state_b_q == Waiting || state_b_q == Idle);
      p_word : assert (word_q != '0 || !filling_q);
      p_listed_a : assert (state_a_q != Waiting ||
                           u_dut.waiting_q.entry[ahead_a_q[IndexWidth-1:0]] == entry_a_q);
      p_listed_b : assert (state_b_q != Waiting ||
                           u_dut.waiting_q.entry[ahead_b_q[IndexWidth-1:0]] == entry_b_q);
      p_order_inside : assert (state_a_q != Waiting || state_b_q != Waiting ||
                               ahead_a_q < ahead_b_q);
      p_range : assert (waiting_q <= count_t'(Entries));
      p_held_a : assert (state_a_q != Held || held_q[entry_a_q[IndexWidth-1:0]] && entry_a_q < EntryWidth'(Entries));
      p_held_b : assert (state_b_q != Held || held_q[entry_b_q[IndexWidth-1:0]] && entry_b_q < EntryWidth'(Entries));
      p_witness : assert (u_dut.witness_q == u_dut.twin_q.toggle &&
                          u_dut.header_witness_q == u_dut.twin_q.header_toggle &&
                          u_dut.records_witness_q == u_dut.twin_q.records_toggle &&
                          u_dut.entry_lost_q == '0);
    end
  end

  // Without upsets every waiting header is a clean code word. The induction
  // closes far sooner with this stated for every entry.
  for (genvar e = 0; e < Entries; e++) begin : g_clean
    always_comb begin
      if (started_q && rst_ni) begin
        p_clean : assert (!waiting_mask[e] ||
                          (!u_dut.header_single[e] && !u_dut.header_double[e]));
      end
    end
  end

endmodule
