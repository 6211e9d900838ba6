// ============================================================================
// lul_candidate_queue.sv : candidate pool with ordered waiting list
// ============================================================================

module lul_candidate_queue
  import lul_pkg::*;
#(
    parameter  lul_cfg_t    Cfg            = LulCfgBarrel,
    parameter  type         cand_write_t   = lul_pkg::lul_cand_write_t,
    parameter  type         cand_head_t    = lul_pkg::lul_cand_head_t,
    parameter  type         record_read_t  = lul_pkg::lul_record_read_t,
    parameter  type         release_t      = lul_pkg::lul_release_t,
    localparam int unsigned OccupancyWidth = $clog2(Cfg.queue_depth + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             refresh_i,
    input  cand_write_t                      cand_write_i,
    output cand_head_t                       head_o,
    input  logic                             pop_i,
    input  record_read_t                     record_read_i,
    output lul_record_word_t                 record_data_o,
    input  release_t                         release_i,
    output logic                             overflow_o,
    output logic                             accepted_o,
    output logic                             loss_o,
    output logic        [OccupancyWidth-1:0] occupancy_o
);

  localparam int unsigned Entries = Cfg.queue_depth;
  localparam int unsigned WordWidth = $clog2(RecordWords);
  localparam int unsigned AddrWidth = EntryWidth + WordWidth;
  localparam int unsigned HeaderBits = $bits(lul_header_t);
  localparam int unsigned HeaderCheckBits = CodeBits - DataBits;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [Entries-1:0] entry_mask_t;

  // header in a shortened (72,64) code, check bits above the header
  typedef struct packed {
    logic [HeaderCheckBits-1:0] check;
    lul_header_t                data;
  } header_code_t;

  // what the last edges behind the data root and leaf gates were to do,
  // beside the witnesses
  typedef struct packed {
    logic toggle;
    logic header_toggle;
    logic records_toggle;
    logic wrote;
    logic read;
    logic accepted;
  } twin_t;

  // candidate being written
  typedef struct packed {
    logic   active;
    entry_t entry;
  } fill_t;

  // entries in arrival order, the head at position 0
  typedef struct packed {
    logic [OccupancyWidth-1:0] count;
    entry_t [Entries-1:0]      entry;
  } waiting_t;

  function automatic entry_t lowest_entry(entry_mask_t entries);
    entry_t entry;
    entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (entries[e]) entry = EntryWidth'(e);
    end
    return entry;
  endfunction

  function automatic logic [OccupancyWidth-1:0] count_entries(entry_mask_t entries);
    logic [OccupancyWidth-1:0] count;
    count = '0;
    for (int e = 0; e < Entries; e++) count = count + OccupancyWidth'(entries[e]);
    return count;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  entry_mask_t                           busy_q;
  entry_mask_t                           busy_d;
  logic                                  busy_load;
  entry_mask_t                           alloc_mask;
  entry_mask_t                           release_mask;
  entry_t                                alloc_entry;
  logic                                  any_free;

  fill_t                                 fill_q;
  fill_t                                 fill_d;
  logic                                  fill_load;

  logic                                  starting;
  logic                                  allocate;
  logic                                  overflow;
  logic                                  accept;
  logic                                  word_write;
  entry_t                                write_entry;
  logic                                  records_clk;
  logic                                  header_clk;

  logic                                  root_clk;
  logic                                  data_load;
  logic                                  header_load;
  logic                                  records_load;
  logic                                  witness_q;
  logic                                  header_witness_q;
  logic                                  records_witness_q;
  twin_t                                 twin_q;
  twin_t                                 twin_d;
  logic                                  edge_lost;
  logic                                  root_lost;
  logic                                  header_lost;
  logic                                  records_lost;
  logic                                  write_lost;
  logic                                  read_lost;
  logic                                  header_repair;
  logic                                  repair_at_head;
  header_code_t                          header_shadow_q;
  logic                                  header_shadow_clk;
  entry_mask_t                           entry_lost_q;
  entry_mask_t                           entry_lost_d;
  lul_record_word_t                      record_read_data;
  logic         [                   2:0] copy_root_clk;
  (* keep *) logic [2:0]                 wake_q;
  logic                                  wake_d;
  logic                                  wake_voted;

  header_code_t                          header_q      [Entries];
  header_code_t                          header_write;
  header_code_t                          header_fixed;
  // the data bits of the codes and the pad bits of the decoded word are left
  // unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [          CodeBits-1:0] header_encoded;
  logic         [          CodeBits-1:0] fixed_encoded;
  logic         [          DataBits-1:0] head_decoded;
  /* verilator lint_on UNUSEDSIGNAL */
  lul_header_t                           header_view   [Entries];
  logic         [           Entries-1:0] header_single;
  logic         [           Entries-1:0] header_double;
  logic                                  head_single;
  logic                                  head_double;
  logic                                  head_fix;
  header_code_t                          head_code;

  waiting_t                              waiting_q;
  waiting_t                              waiting_d;
  logic                                  waiting_pop;
  logic                                  waiting_update;
  entry_t                                waiting_head;
  logic                                  waiting_empty;

  // ==========================================================================
  // Root gates
  // ==========================================================================

  // The pool has work while an entry is busy, because a pop, a record read
  // and a release all name a busy entry. The busy flag of the next cycle is
  // registered on the free clock once per copy, and the copies are kept apart
  // so that one upset reaches the root of one copy only. A first word arrives
  // without warning and opens the roots directly.
  assign wake_d = (busy_d != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else begin
      wake_q <= {3{wake_d}};
    end
  end

  assign wake_voted = (wake_q[0] & wake_q[1]) | (wake_q[0] & wake_q[2]) | (wake_q[1] & wake_q[2]);

  lul_clock_gate u_root_gate (
      .clk_i        (clk_i),
      .enable_i     (wake_voted || cand_write_i.valid || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
  );

  for (genvar k = 0; k < 3; k++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (wake_q[k] || cand_write_i.valid || edge_lost || refresh_i || !rst_ni),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[k])
    );
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================

  // Allocation sees the busy bits of the previous cycle, so a release in the
  // same cycle does not make room for it.
  assign any_free = (busy_q != '1);
  assign alloc_entry = lowest_entry(~busy_q);

  assign starting = cand_write_i.valid && cand_write_i.first;
  assign allocate = starting && any_free;
  assign overflow = starting && !any_free;

  assign alloc_mask = allocate ? (entry_mask_t'(1) << alloc_entry) : '0;
  assign release_mask = release_i.valid ? (entry_mask_t'(1) << release_i.entry) : '0;
  assign busy_d = (busy_q & ~release_mask) | alloc_mask;
  assign busy_load = allocate || release_i.valid;

  // the last word of a candidate that holds an entry
  assign accept = cand_write_i.valid && cand_write_i.last && !cand_write_i.first && fill_q.active;

  lul_tmr_reg #(
      .T         (entry_mask_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_busy (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (busy_load),
      .refresh_i (refresh_i),
      .d_i       (busy_d),
      .q_o       (busy_q)
  );

  // words of a dropped candidate find fill_q inactive and are ignored
  always_comb begin
    fill_d = fill_q;
    if (starting) begin
      fill_d.active = any_free;
      fill_d.entry  = alloc_entry;
    end else if (accept) begin
      fill_d.active = 1'b0;
    end
  end

  assign fill_load = starting || accept;

  lul_tmr_reg #(
      .T         (fill_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_fill (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (fill_load),
      .refresh_i (refresh_i),
      .d_i       (fill_d),
      .q_o       (fill_q)
  );

  // ==========================================================================
  // Records
  // ==========================================================================

  assign word_write  = cand_write_i.valid && (cand_write_i.first ? any_free : fill_q.active);
  assign write_entry = cand_write_i.first ? alloc_entry : fill_q.entry;

  assign records_load = word_write || record_read_i.valid;

  lul_clock_gate u_clock_gate_records (
      .clk_i        (root_clk),
      .enable_i     (records_load),
      .test_enable_i(1'b0),
      .clk_o        (records_clk)
  );

  lul_ram_1r1w #(
      .Width($bits(lul_record_word_t)),
      .Depth(Entries * RecordWords)
  ) u_records (
      .clk_i       (records_clk),
      .write_i     (word_write),
      .write_addr_i(AddrWidth'({write_entry, cand_write_i.word})),
      .write_data_i(cand_write_i.records),
      .read_i      (record_read_i.valid),
      .read_addr_i (AddrWidth'({record_read_i.entry, record_read_i.word})),
      .read_data_o (record_read_data)
  );

  // A read whose edge was lost leaves the word of the read before, so every
  // record of it is made to fail its parity.
  always_comb begin
    record_data_o = record_read_data;
    for (int k = 0; k < RecordsPerWord; k++) begin
      record_data_o[k].parity = record_read_data[k].parity ^ read_lost;
    end
  end

  // ==========================================================================
  // Headers and waiting list
  // ==========================================================================

  // One gate serves all headers, and the write enables stay as the hold
  // multiplexer, so an extra edge from an upset latch rewrites every header
  // with its own value.
  assign header_load = accept || head_fix || header_repair;

  lul_clock_gate u_clock_gate_header (
      .clk_i        (root_clk),
      .enable_i     (header_load),
      .test_enable_i(1'b0),
      .clk_o        (header_clk)
  );

  // header code
  lul_secded_enc #(
      .DataWidth(DataBits)
  ) u_header_enc (
      .data_i(DataBits'(cand_write_i.header)),
      .code_o(header_encoded)
  );

  assign header_write = '{check: header_encoded[CodeBits-1:DataBits], data: cand_write_i.header};

  // The entry being filled never waits, so an acceptance and a head rewrite
  // never meet. A repair comes in the cycle after an acceptance and takes
  // the place of a head rewrite of the same entry.
  always_ff @(posedge header_clk) begin
    if (accept) header_q[fill_q.entry] <= header_write;
    if (head_fix) header_q[waiting_head] <= header_fixed;
    if (header_repair) header_q[fill_q.entry] <= header_shadow_q;
  end

  // The shadow of the last header accepted has a root of its own, so one
  // lost edge never reaches both.
  lul_clock_gate u_header_shadow_gate (
      .clk_i        (clk_i),
      .enable_i     (accept || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (header_shadow_clk)
  );

  always_ff @(posedge header_shadow_clk) begin
    if (accept) header_shadow_q <= header_write;
  end

  assign waiting_empty = (waiting_q.count == '0);
  assign waiting_head  = waiting_q.entry[0];
  assign waiting_pop   = pop_i && head_o.valid;

  // A pop shifts the list down by one, and an acceptance is placed behind the
  // last entry that stays.
  always_comb begin
    logic [OccupancyWidth-1:0] tail;
    waiting_d = waiting_q;
    tail      = waiting_q.count - OccupancyWidth'(waiting_pop);
    if (waiting_pop) begin
      for (int e = 0; e < Entries - 1; e++) waiting_d.entry[e] = waiting_q.entry[e+1];
    end
    if (accept) waiting_d.entry[tail[EntryWidth-1:0]] = fill_q.entry;
    waiting_d.count = tail + OccupancyWidth'(accept);
  end

  assign waiting_update = accept || waiting_pop;

  lul_tmr_reg #(
      .T         (waiting_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_waiting (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (waiting_update),
      .refresh_i (refresh_i),
      .d_i       (waiting_d),
      .q_o       (waiting_q)
  );

  // Every entry forms its syndrome beside its flops, so that the head
  // multiplexer, which the waiting list drives late, is followed by no
  // decoder. Hsiao columns have odd weight, so an odd syndrome is a single
  // error and an even one other than zero a double error. A double error
  // leaves the stored bits as they are and makes the parity wrong over them,
  // so the sequencer aborts the road with the input error as it did before
  // the code.
  for (genvar e = 0; e < Entries; e++) begin : g_header_check
    // verilator lint_off UNUSEDSIGNAL
    logic [CodeBits-1:0] code;
    // verilator lint_on UNUSEDSIGNAL
    logic [HeaderCheckBits-1:0] syndrome;

    lul_secded_enc #(
        .DataWidth(DataBits)
    ) u_enc (
        .data_i(DataBits'(header_q[e].data)),
        .code_o(code)
    );

    assign syndrome         = code[CodeBits-1:DataBits] ^ header_q[e].check;
    assign header_single[e] = ^syndrome;
    assign header_double[e] = (syndrome != '0) && !header_single[e];

    always_comb begin
      header_view[e] = header_q[e].data;
      if (header_double[e] || entry_lost_q[e] ||
          (write_lost && (fill_q.entry == entry_t'(e)))) begin
        header_view[e].parity = !(^header_q[e].data[HeaderBits-2:0]);
      end
    end
  end

  assign head_single = header_single[waiting_head];
  assign head_double = header_double[waiting_head];

  // A head with a single error is held back for one cycle, in which its word
  // is rewritten corrected, so the sequencer sees the header as written.
  assign head_fix  = !waiting_empty && head_single;
  assign head_code = header_q[waiting_head];

  lul_secded_dec #(
      .DataWidth(DataBits)
  ) u_header_dec (
      .code_i  ({head_code.check, (DataBits - HeaderBits)'(0), head_code.data}),
      .data_o  (head_decoded),
      /* verilator lint_off PINCONNECTEMPTY */
      .single_o(),
      .double_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lul_secded_enc #(
      .DataWidth(DataBits)
  ) u_fix_enc (
      .data_i(DataBits'(head_decoded[HeaderBits-1:0])),
      .code_o(fixed_encoded)
  );

  assign header_fixed = '{
      check: fixed_encoded[CodeBits-1:DataBits],
      data: lul_header_t'(head_decoded[HeaderBits-1:0])
  };

  // Zero the head while the list is empty so no unwritten header leaves the
  // block. A head whose header is being repaired is held back for that
  // cycle.
  assign head_o.valid  = !waiting_empty && !head_single && !repair_at_head;
  assign head_o.entry  = waiting_empty ? '0 : waiting_head;
  assign head_o.header = waiting_empty ? '0 : header_view[waiting_head];

  // ==========================================================================
  // Lost-edge witness
  // ==========================================================================

  // One witness sits behind the data root and toggles on every load there,
  // and one behind each of the header and records gates toggles on every
  // load through that gate. Their twin on the copy roots follows all three
  // and notes whether the load wrote a candidate word, accepted it or read a
  // record. A witness differs from its twin for one cycle after an edge that
  // its gate or the data root lost. A lost word write leaves a word of an
  // earlier candidate in the entry being filled, which is then marked until
  // its next allocation, and a marked header fails its parity at the head.
  // The entry is also marked at once, because it can reach the head in that
  // cycle. A lost acceptance leaves the header of the entry's last candidate,
  // which names another crossing and road, so the header is written again
  // from the shadow, and again until the witness agrees. The twin also loads
  // in the cycle after an acceptance or repair, so its note lasts one cycle.
  // A lost read leaves the record word of the read before, so every record
  // of it fails its parity. A lost rewrite of a corrected head needs
  // nothing, because the head is rewritten again.
  assign data_load = records_load || header_load;

  always_ff @(posedge root_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      witness_q <= 1'b0;
    end else if (data_load) begin
      witness_q <= !witness_q;
    end
  end

  always_ff @(posedge header_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      header_witness_q <= 1'b0;
    end else if (header_load) begin
      header_witness_q <= !header_witness_q;
    end
  end

  always_ff @(posedge records_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      records_witness_q <= 1'b0;
    end else if (records_load) begin
      records_witness_q <= !records_witness_q;
    end
  end

  always_comb begin
    twin_d.toggle         = witness_q ^ data_load;
    twin_d.header_toggle  = header_witness_q ^ header_load;
    twin_d.records_toggle = records_witness_q ^ records_load;
    twin_d.wrote          = word_write;
    twin_d.read           = record_read_i.valid;
    twin_d.accepted       = accept || header_repair;
  end

  lul_tmr_reg #(
      .T         (twin_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_twin (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (data_load || edge_lost || twin_q.accepted),
      .refresh_i (refresh_i),
      .d_i       (twin_d),
      .q_o       (twin_q)
  );

  assign root_lost    = (witness_q != twin_q.toggle);
  assign header_lost  = (header_witness_q != twin_q.header_toggle);
  assign records_lost = (records_witness_q != twin_q.records_toggle);
  assign edge_lost    = root_lost || header_lost || records_lost;
  assign write_lost   = (root_lost || records_lost) && twin_q.wrote;
  assign read_lost    = (root_lost || records_lost) && twin_q.read;
  assign header_repair  = (root_lost || header_lost) && twin_q.accepted;
  assign repair_at_head = header_repair && !waiting_empty && (waiting_head == fill_q.entry);

  always_comb begin
    entry_lost_d = entry_lost_q;
    if (allocate) entry_lost_d[alloc_entry] = 1'b0;
    if (write_lost) entry_lost_d[fill_q.entry] = 1'b1;
  end

  lul_tmr_reg #(
      .T         (entry_mask_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_entry_lost (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (allocate || edge_lost),
      .refresh_i (refresh_i),
      .d_i       (entry_lost_d),
      .q_o       (entry_lost_q)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  assign overflow_o    = overflow;
  assign loss_o        = overflow;
  assign accepted_o    = accept;
  assign occupancy_o   = count_entries(busy_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  localparam logic [WordWidth-1:0] LastWord = WordWidth'(RecordWords - 1);

  lul_header_t  written_header_q[Entries];
  logic         fixed_q;
  entry_t       fixed_entry_q;
  header_code_t fixed_word_q;
  header_code_t fixed_stored;

  assign fixed_stored = header_q[fixed_entry_q];

  // the last rewrite of a head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_q <= 1'b0;
    end else begin
      fixed_q       <= head_fix;
      fixed_entry_q <= waiting_head;
      fixed_word_q  <= header_fixed;
    end
  end

  // headers as written, beside their code words
  always_ff @(posedge clk_i) begin
    if (accept) written_header_q[fill_q.entry] <= cand_write_i.header;
  end

  entry_mask_t                 waiting_set_q;
  entry_mask_t                 outstanding_q;
  entry_mask_t                 push_mask;
  entry_mask_t                 pop_mask;
  entry_mask_t                 release_done_mask;
  logic        [         31:0] arrival_q       [Entries];
  logic        [         31:0] arrival_count_q;
  logic        [         31:0] accepted_total_q;
  logic        [         31:0] released_total_q;
  logic        [WordWidth-1:0] expected_word_q;
  entry_t                      oldest_entry;

  assign push_mask = accept ? (entry_mask_t'(1) << fill_q.entry) : '0;
  assign pop_mask  = waiting_pop ? (entry_mask_t'(1) << waiting_head) : '0;
  assign release_done_mask = release_i.valid ? (entry_mask_t'(1) << release_i.entry) : '0;

  // entries waiting, and entries accepted but not yet released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_set_q <= '0;
      outstanding_q <= '0;
    end else begin
      waiting_set_q <= (waiting_set_q & ~pop_mask) | push_mask;
      outstanding_q <= (outstanding_q & ~release_done_mask) | push_mask;
    end
  end

  // arrival stamps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_count_q <= '0;
    end else if (accept) begin
      arrival_count_q <= arrival_count_q + 1'b1;
      arrival_q[fill_q.entry] <= arrival_count_q;
    end
  end

  always_comb begin
    oldest_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (waiting_set_q[e] && (!waiting_set_q[oldest_entry] ||
                               (arrival_q[e] < arrival_q[oldest_entry]))) begin
        oldest_entry = EntryWidth'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_total_q <= '0;
    end else if (accept) begin
      accepted_total_q <= accepted_total_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_total_q <= '0;
    end else if (release_i.valid) begin
      released_total_q <= released_total_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_word_q <= '0;
    end else if (cand_write_i.valid) begin
      expected_word_q <= cand_write_i.word + 1'b1;
    end
  end

  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate |-> !busy_q[alloc_entry])
  else $error("lul_candidate_queue: busy entry allocated");

  // Words after the first go to the entry being filled, which is busy but
  // holds no accepted candidate.
  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_write |-> (cand_write_i.first ? !busy_q[write_entry]
                                         : fill_q.active && !outstanding_q[write_entry]))
  else $error("lul_candidate_queue: record word written to a busy entry");

  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i.valid |-> busy_q[release_i.entry])
  else $error("lul_candidate_queue: free entry released");

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i.valid |-> outstanding_q[release_i.entry])
  else $error("lul_candidate_queue: entry released without an acceptance or twice");

  a_accept_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !outstanding_q[fill_q.entry])
  else $error("lul_candidate_queue: entry accepted again before its release");

  a_release_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i.valid |-> !waiting_set_q[release_i.entry] &&
                          !(fill_q.active && (fill_q.entry == release_i.entry)))
  else $error("lul_candidate_queue: entry released while waiting or being written");

  // The entry being written is busy but not yet accepted.
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(occupancy_o) == accepted_total_q - released_total_q + 32'(fill_q.active))
  else $error("lul_candidate_queue: occupancy differs from accepted minus released");

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $countones(outstanding_q) == 32'(accepted_total_q - released_total_q))
  else $error("lul_candidate_queue: outstanding entries differ from accepted minus released");

  a_waiting_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !waiting_set_q[fill_q.entry])
  else $error("lul_candidate_queue: entry queued twice");

  a_waiting_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> 32'(waiting_q.count) < Entries)
  else $error("lul_candidate_queue: waiting list full at an acceptance");

  a_waiting_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $countones(waiting_set_q) == 32'(waiting_q.count))
  else $error("lul_candidate_queue: waiting list size differs from the entries waiting");

  a_arrival_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_o.valid |-> head_o.entry == oldest_entry)
  else $error("lul_candidate_queue: head %0d is not the oldest waiting entry %0d", head_o.entry,
              oldest_entry);

  a_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_write_i.valid |-> (cand_write_i.word == expected_word_q) &&
                             (cand_write_i.first == (cand_write_i.word == '0)) &&
                             (cand_write_i.last == (cand_write_i.word == LastWord)))
  else $error("lul_candidate_queue: candidate words out of order");

  // A header read with at most one flipped bit is the header written.
  a_header_corrected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_o.valid && !head_double |-> head_o.header == written_header_q[head_o.entry])
  else $error("lul_candidate_queue: header of entry %0d read as %h, written as %h",
              head_o.entry, head_o.header, written_header_q[head_o.entry]);

  a_header_double :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_o.valid && head_double |-> ^head_o.header)
  else $error("lul_candidate_queue: header of entry %0d with a double error passes its parity",
              head_o.entry);

  // A rewritten head is clean in the next cycle unless it is upset again.
  a_fix_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fixed_q |-> waiting_head == fixed_entry_q &&
                  (!head_single || (fixed_stored != fixed_word_q)))
  else $error("lul_candidate_queue: rewritten header of entry %0d still fails its code",
              waiting_head);

  // Every load behind the roots falls in a cycle in which they are open.
  a_root_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_load || fill_load || waiting_update || word_write || record_read_i.valid || head_fix |->
      wake_voted || cand_write_i.valid)
  else $error("lul_candidate_queue: a load while the roots are closed");
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
