// ============================================================================
// lul_road_builder.sv : road table, event scan and candidate write-out
// ============================================================================

module lul_road_builder
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg          = LulCfgBarrel,
    parameter type      event_t      = lul_pkg::lul_event_t,
    parameter type      road_write_t = lul_pkg::lul_road_write_t,
    parameter type      cand_write_t = lul_pkg::lul_cand_write_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        refresh_i,
    input  logic                        event_valid_i,
    input  event_t                      event_i,
    output logic                        event_ready_o,
    input  road_write_t                 road_write_i,
    output logic                        road_write_ready_o,
    input  logic        [RoadWidth-1:0] road_read_index_i,
    output lul_road_t                   road_read_o,
    // only min_hits and min_ht are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lul_config_t                 config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        config_error_i,
    output cand_write_t                 cand_write_o,
    output logic                        event_parity_o,
    output logic                        road_parity_o,
    output logic                        road_error_o,
    output logic                        loss_o
);

  localparam int unsigned RoadCount = Cfg.roads;
  localparam int unsigned Buffers = 2;
  localparam int unsigned WordWidth = $clog2(RecordWords);
  localparam int unsigned PositionWidth = 16;
  localparam int unsigned BoundWidth = PositionWidth - 4;
  localparam int unsigned HeldMaskBits = (RecordWords - 1) * RecordsPerWord;
  localparam logic [WordWidth-1:0] LastWord = WordWidth'(RecordWords - 1);

  // event buffer codes: a (39,32) code per hit, a (72,64) code over the
  // crossing and the mask, both shortened
  localparam int unsigned HitBits = $bits(lul_event_hit_t);
  localparam int unsigned HitDataBits = 32;
  localparam int unsigned HitCheckBits = HitCodeBits - HitDataBits;
  localparam int unsigned TagBits = CrossingWidth + Layers;
  localparam int unsigned TagCheckBits = CodeBits - DataBits;

  typedef logic signed [PositionWidth-1:0] position_t;
  typedef logic signed [BoundWidth-1:0] bound_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [RoadWidth-1:0] road_index_t;
  typedef logic [RoadCount-1:0] road_mask_t;
  typedef logic [RecordsPerWord-1:0] group_mask_t;
  typedef logic [RecordsPerWord-1:0][StrawWidth-1:0] group_straw_t;
  typedef lul_event_hit_t [RecordsPerWord-1:0] hit_group_t;
  typedef position_t [RecordsPerWord-1:0] group_position_t;
  typedef logic [HitCheckBits-1:0] hit_check_t;
  typedef hit_check_t [RecordsPerWord-1:0] group_check_t;

  // The data bits keep the layout of the event, with the check bits above.
  typedef struct packed {
    logic [Layers-1:0][HitCheckBits-1:0] hit_check;
    logic [TagCheckBits-1:0]             tag_check;
    event_t                              data;
  } event_code_t;

  typedef enum logic [1:0] {
    BufferFree = 2'd0,
    BufferWait,
    BufferScan,
    BufferWrite
  } buffer_state_e;

  // ==========================================================================
  // Control state types
  // ==========================================================================

  typedef struct packed {
    buffer_state_e second;
    buffer_state_e first;
  } buffers_t;

  typedef struct packed {
    logic  active;
    word_t cycle;
    logic  buffer;
  } fetch_t;

  typedef struct packed {
    logic  valid;
    word_t cycle;
    logic  buffer;
    logic  error;
  } compare_t;

  typedef struct packed {
    logic                  error;
    logic                  config_error;
    logic [CountWidth-1:0] min_hits;
    logic [CountWidth-1:0] min_ht;
  } scan_t;

  localparam scan_t ScanReset = '{
      error: 1'b0,
      config_error: 1'b0,
      min_hits: CountWidth'(1),
      min_ht: '0
  };

  typedef struct packed {
    logic valid;
    logic buffer;
  } tally_t;

  typedef struct packed {
    logic        valid;
    logic        buffer;
    logic        error;
    logic        config_error;
    logic        any;
    road_index_t road;
    road_mask_t  pass;
  } result_t;

  // next_road and more are derived from pending a cycle late, which is in
  // time because the next road is taken seven cycles after pending changes
  typedef struct packed {
    logic        active;
    logic        buffer;
    logic        config_error;
    road_index_t road;
    word_t       word;
    logic        more;
    road_index_t next_road;
    road_mask_t  pending;
  } write_t;

  typedef struct packed {
    logic  valid;
    word_t word;
    logic  usable;
    logic  config_error;
  } emit_t;

  typedef struct packed {
    logic  valid;
    logic  first;
    logic  last;
    word_t word;
  } cand_t;

  // ==========================================================================
  // Road arithmetic
  // ==========================================================================

  function automatic position_t slope_of(logic [7:0] slope);
    return position_t'({{(PositionWidth - 8) {slope[7]}}, slope});
  endfunction

  function automatic position_t straw_position(logic [StrawWidth-1:0] straw);
    return position_t'({straw, 4'b0000});
  endfunction

  function automatic bound_t lower_bound(logic [StrawWidth-1:0] base, logic [3:0] half_width);
    return bound_t'(base) - bound_t'(half_width);
  endfunction

  function automatic bound_t upper_bound(logic [StrawWidth-1:0] base, logic [3:0] half_width);
    return bound_t'(base) + bound_t'(half_width);
  endfunction

  // The window test |16 straw - 16 base - slope l| <= 16 half_width is done
  // in whole straws: with a = 16 straw - slope l, it holds exactly when
  // floor(a / 16) >= base - half_width and ceil(a / 16) <= base + half_width.
  function automatic logic in_window(position_t a, bound_t lower, bound_t upper);
    bound_t whole;
    logic   fraction;
    whole    = a[PositionWidth-1:4];
    fraction = (a[3:0] != '0);
    return (whole >= lower) && ((whole < upper) || ((whole == upper) && !fraction));
  endfunction

  function automatic logic [2:0] group_count(group_mask_t bits);
    logic [2:0] count;
    count = '0;
    for (int k = 0; k < RecordsPerWord; k++) count = count + 3'(bits[k]);
    return count;
  endfunction

  // popcount as a tree of four byte counts
  function automatic logic [CountWidth-1:0] mask_count(logic [Layers-1:0] mask);
    logic [3:0][3:0] quarter;
    for (int q = 0; q < 4; q++) begin
      quarter[q] = '0;
      for (int l = 0; l < 8; l++) quarter[q] = quarter[q] + 4'(mask[8*q+l]);
    end
    return (CountWidth'(quarter[0]) + CountWidth'(quarter[1])) +
           (CountWidth'(quarter[2]) + CountWidth'(quarter[3]));
  endfunction

  function automatic road_index_t lowest_road(road_mask_t roads);
    road_index_t road;
    road = '0;
    for (int r = RoadCount - 1; r >= 0; r--) begin
      if (roads[r]) road = RoadWidth'(r);
    end
    return road;
  endfunction

  function automatic road_mask_t road_bit(road_index_t road);
    return road_mask_t'(1) << road;
  endfunction

  // The record parity is carried over from the hit parity, not regenerated,
  // so an upset of the read registers still fails downstream checks.
  function automatic lul_record_t record_of(lul_event_hit_t hit);
    lul_record_t record;
    record.parity = hit.parity ^ (^hit.straw);
    record.ht     = hit.ht;
    record.tot    = hit.tot;
    record.drift  = hit.drift;
    return record;
  endfunction

  function automatic lul_event_hit_t poisoned_hit(lul_event_hit_t hit);
    lul_event_hit_t poisoned;
    poisoned        = hit;
    poisoned.parity = !(^hit[HitBits-2:0]);
    return poisoned;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                         data_clk;
  logic                         data_enable;
  logic                         root_clk;
  logic         [          2:0] copy_root_clk;
  (* keep *) logic [2:0]        wake_q;
  logic                         wake_d;
  logic                         wake_voted;

  buffers_t                     buffers_q;
  buffers_t                     buffers_d;
  buffer_state_e                buffer_state  [Buffers];
  logic         [  Buffers-1:0] buffer_waiting;
  logic                         fill;
  logic                         fill_buffer;
  logic                         buffer_update;
  event_code_t                  event_q       [Buffers];
  event_code_t                  event_write;
  // the data bits of the codes are taken from the event itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     CodeBits-1:0] tag_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [CrossingWidth-1:0] event_crossing [Buffers];
  logic         [   Layers-1:0] event_mask    [Buffers];
  logic         [  Buffers-1:0] header_error;

  lul_road_t                    road_table    [RoadCount];
  road_mask_t                   road_usable;
  road_mask_t                   road_corrupt;
  road_mask_t                   road_claimed;
  logic                         scan_running;
  logic                         road_write;
  logic                         write_hold;

  fetch_t                       fetch_q;
  fetch_t                       fetch_d;
  logic                         fetch_last;
  logic                         scan_start;
  logic                         scan_buffer_next;
  hit_group_t                   fetch_hits;
  hit_group_t                   fetch_stored;
  group_check_t                 fetch_check;
  group_mask_t                  fetch_mask;
  group_straw_t                 fetch_straw;
  group_mask_t                  fetch_ht;
  logic                         fetch_error;

  compare_t                     compare_q;
  compare_t                     compare_d;
  logic                         compare_valid_q;
  word_t                        compare_cycle_q;
  logic                         compare_buffer_q;
  logic                         compare_error_q;
  group_straw_t                 compare_straw_q;
  group_mask_t                  compare_ht_q;
  group_mask_t                  compare_mask_q;
  logic                         compare_first;
  logic                         compare_last;
  scan_t                        scan_q;
  scan_t                        scan_d;

  tally_t                       tally_q;
  tally_t                       tally_d;
  road_mask_t                   tally_pass;

  result_t                      result_q;
  result_t                      result_d;
  logic                         result_discard;
  logic                         result_leave;

  write_t                       write_q;
  write_t                       write_d;
  logic                         writer_free;
  logic                         write_last_word;
  logic                         write_finish;
  logic                         transfer;
  hit_group_t                   write_hits;
  hit_group_t                   write_stored;
  group_check_t                 write_check;
  lul_road_t                    write_entry;

  emit_t                        emit_q;
  emit_t                        emit_d;
  logic                         emit_first;
  logic                         emit_last;
  road_index_t                  emit_road_q;
  logic                         emit_road_parity_q;
  logic         [CrossingWidth-1:0] emit_crossing_q;
  logic                         emit_crossing_parity_q;
  logic                         emit_fault_q;
  position_t                    emit_step_q;
  group_position_t              emit_low_q;
  group_position_t              emit_high_q;
  group_straw_t                 emit_straw_q;
  lul_record_word_t             emit_record_q;
  group_mask_t                  emit_mask_q;
  group_mask_t                  emit_match;
  lul_record_word_t             emit_records;
  logic         [HeldMaskBits-1:0] mask_q;
  logic                         mask_parity_q;
  lul_header_t                  emit_header;

  cand_t                        cand_q;
  cand_t                        cand_d;
  lul_record_word_t             cand_records_q;
  lul_header_t                  cand_header_q;
  lul_header_t                  cand_header;

  logic                         witness_q;
  logic                         twin_q;
  logic                         twin_d;
  logic                         edge_lost;
  logic         [  Buffers-1:0] buffer_lost_q;
  logic         [  Buffers-1:0] buffer_lost_d;
  logic                         buffer_lost_load;
  logic                         cand_lost_q;
  logic                         cand_lost_d;
  logic                         cand_lost_load;

  // ==========================================================================
  // Root gates
  // ==========================================================================

  // The builder has work while a buffer is not free, a word is being written
  // out or the candidate port is still valid. That flag of the next cycle is
  // registered on the free clock once per copy, and the copies are kept apart
  // so that one upset reaches the root of one copy only. An offered event or
  // table write arrives without warning and opens the roots directly.
  assign wake_d = (buffers_d.first != BufferFree) || (buffers_d.second != BufferFree) ||
                  write_q.active || emit_q.valid;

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
      .enable_i     (wake_voted || event_valid_i || road_write_i.valid || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
  );

  for (genvar k = 0; k < 3; k++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (wake_q[k] || event_valid_i || road_write_i.valid || edge_lost || refresh_i ||
                       !rst_ni),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[k])
    );
  end

  // ==========================================================================
  // Clock gate
  // ==========================================================================

  // Tables, buffers and the pipeline data sit behind the coarse gate, which
  // sits behind the data root. The TMR registers take the copy roots and gate
  // each copy by itself, because a missed edge of a shared gate would drop a
  // load in all three copies.
  //
  // The enable is read from the inputs and the voted state alone. A stage that
  // is valid owns a buffer, and the emit stage runs one cycle past the
  // buffer's release, so every load of a gated register falls in a cycle in
  // which the gate is open.
  assign data_enable = event_valid_i || road_write_i.valid ||
                       (buffers_q.first != BufferFree) || (buffers_q.second != BufferFree) ||
                       emit_q.valid;

  lul_clock_gate u_clock_gate (
      .clk_i        (root_clk),
      .enable_i     (data_enable),
      .test_enable_i(1'b0),
      .clk_o        (data_clk)
  );

  // ==========================================================================
  // Lost-edge witness
  // ==========================================================================

  // The witness sits behind the gate and toggles on every enabled edge, and
  // its twin on the copy roots follows it. They differ for one cycle after an
  // edge that the data root or the gate lost, and everything in flight is
  // then marked. A marked event is discarded at its tally with the event
  // error and the loss flag, and a marked candidate leaves with a wrong
  // header parity, so the sequencer aborts it with the input error.
  always_ff @(posedge data_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      witness_q <= 1'b0;
    end else if (data_enable) begin
      witness_q <= !witness_q;
    end
  end

  assign twin_d = data_enable ? !witness_q : witness_q;

  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0),
      .CopyClocks(1'b1)
  ) u_twin (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (data_enable || edge_lost),
      .refresh_i (refresh_i),
      .d_i       (twin_d),
      .q_o       (twin_q)
  );

  assign edge_lost = (witness_q != twin_q);

  // events held at the loss, cleared by the next fill
  always_comb begin
    buffer_lost_d = buffer_lost_q;
    for (int b = 0; b < Buffers; b++) begin
      if (edge_lost && (buffer_state[b] != BufferFree)) buffer_lost_d[b] = 1'b1;
    end
    if (fill) buffer_lost_d[fill_buffer] = 1'b0;
  end

  assign buffer_lost_load = fill || edge_lost;

  lul_tmr_reg #(
      .T         (logic [Buffers-1:0]),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_buffer_lost (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (buffer_lost_load),
      .refresh_i (refresh_i),
      .d_i       (buffer_lost_d),
      .q_o       (buffer_lost_q)
  );

  // Candidates being written out at the loss, kept until the last header of
  // the road at the candidate port has left. A road that finishes in the
  // cycle of the loss is marked at the port by edge_lost itself.
  always_comb begin
    cand_lost_d = cand_lost_q && !(cand_q.valid && cand_q.last);
    if (edge_lost && (write_q.active || emit_q.valid || (cand_q.valid && !cand_q.last))) begin
      cand_lost_d = 1'b1;
    end
  end

  assign cand_lost_load = edge_lost || cand_q.valid;

  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0),
      .CopyClocks(1'b1)
  ) u_cand_lost (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (cand_lost_load),
      .refresh_i (refresh_i),
      .d_i       (cand_lost_d),
      .q_o       (cand_lost_q)
  );

  // ==========================================================================
  // Event buffers
  // ==========================================================================

  assign buffer_state[0] = buffers_q.first;
  assign buffer_state[1] = buffers_q.second;

  assign event_ready_o = (buffer_state[0] == BufferFree) || (buffer_state[1] == BufferFree);
  assign fill          = event_valid_i && event_ready_o;
  assign fill_buffer   = (buffer_state[0] != BufferFree);

  // Each hit, parity bit included, gets a code of its own, and the crossing
  // and the mask share one. A hit that arrives with a wrong parity keeps it.
  for (genvar l = 0; l < Layers; l++) begin : g_hit_enc
    // verilator lint_off UNUSEDSIGNAL
    logic [HitCodeBits-1:0] code;
    // verilator lint_on UNUSEDSIGNAL

    lul_secded_enc #(
        .DataWidth(HitDataBits)
    ) u_enc (
        .data_i(HitDataBits'(event_i.hits[l])),
        .code_o(code)
    );

    assign event_write.hit_check[l] = code[HitCodeBits-1:HitDataBits];
  end

  lul_secded_enc #(
      .DataWidth(DataBits)
  ) u_tag_enc (
      .data_i(DataBits'({event_i.crossing, event_i.mask})),
      .code_o(tag_code)
  );

  assign event_write.tag_check = tag_code[CodeBits-1:DataBits];

  assign event_write.data = event_i;

  always_ff @(posedge data_clk) begin
    if (fill) event_q[fill_buffer] <= event_write;
  end

  // The crossing and the mask of both buffers are decoded for the scan and
  // the write-out. A double error fails the event header check.
  for (genvar b = 0; b < Buffers; b++) begin : g_tag_dec
    // verilator lint_off UNUSEDSIGNAL
    logic [DataBits-1:0] data;
    // verilator lint_on UNUSEDSIGNAL

    lul_secded_dec #(
        .DataWidth(DataBits)
    ) u_dec (
        .code_i  ({event_q[b].tag_check, (DataBits - TagBits)'(0), event_q[b].data.crossing,
                   event_q[b].data.mask}),
        .data_o  (data),
        /* verilator lint_off PINCONNECTEMPTY */
        .single_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .double_o(header_error[b])
    );

    assign {event_crossing[b], event_mask[b]} = data[TagBits-1:0];
  end

  // buffer ownership
  always_comb begin
    buffer_state_e state[Buffers];
    for (int b = 0; b < Buffers; b++) state[b] = buffer_state[b];
    if (fill) state[fill_buffer] = BufferWait;
    if (scan_start) state[scan_buffer_next] = BufferScan;
    if (result_discard) state[result_q.buffer] = BufferFree;
    if (transfer) state[result_q.buffer] = BufferWrite;
    if (write_finish) state[write_q.buffer] = BufferFree;
    buffers_d = '{second: state[1], first: state[0]};
  end

  assign buffer_update = fill || scan_start || result_discard || transfer || write_finish;

  lul_tmr_reg #(
      .T         (buffers_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_buffers (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (buffer_update),
      .refresh_i (refresh_i),
      .d_i       (buffers_d),
      .q_o       (buffers_q)
  );

  for (genvar b = 0; b < Buffers; b++) begin : g_waiting
    assign buffer_waiting[b] = (buffer_state[b] == BufferWait);
  end

  // ==========================================================================
  // Road table
  // ==========================================================================

  // The write-out recomputes the matched layers from the entry, so a road is
  // written only while no scan runs and no scanned event still has to write
  // it out. A held write stops the next scan, which bounds its wait by the
  // write-out of the two events already in the builder.
  assign scan_running = fetch_q.active || compare_valid_q || tally_q.valid;
  assign road_claimed = (result_q.valid ? result_q.pass : '0) |
                        (write_q.active ? (write_q.pending | road_bit(write_q.road)) : '0);
  assign road_write_ready_o = !scan_running && !road_claimed[road_write_i.index];
  assign road_write = road_write_i.valid && road_write_ready_o;
  assign write_hold = road_write_i.valid && !road_write_ready_o;

  // Each entry is voted with its parity bit, and the parity is checked on the
  // voted value. One upset copy is outvoted and rewritten at the next refresh,
  // while the same bit upset in two copies fails the parity.
  for (genvar r = 0; r < RoadCount; r++) begin : g_table
    lul_road_t entry;

    lul_tmr_reg #(
        .T         (lul_road_t),
        .ResetValue('0),
        .CopyClocks(1'b1)
    ) u_entry (
        .clk_i     (clk_i),
        .copy_clk_i(copy_root_clk),
        .rst_ni    (rst_ni),
        .enable_i  (road_write && (road_write_i.index == RoadWidth'(r))),
        .refresh_i (refresh_i),
        .d_i       (road_write_i.entry),
        .q_o       (entry)
    );

    assign road_table[r]   = entry;
    assign road_corrupt[r] = ^entry;
    assign road_usable[r]  = entry.enable && !road_corrupt[r];
  end

  // The error is a level from the voted entries, so it is seen while the
  // gates are closed. A refresh stores the failing value in all three copies,
  // and the error stays until the entry is written again.
  assign road_error_o = (road_corrupt != '0);
  assign road_read_o  = road_table[road_read_index_i];

  // ==========================================================================
  // Scan fetch
  // ==========================================================================

  // One group of four hits is registered a cycle ahead of its compare. The
  // next scan may start in the last fetch cycle, and its result register is
  // free by then because a third event would need a third buffer.
  assign fetch_last = fetch_q.active && (fetch_q.cycle == LastWord);
  assign scan_buffer_next = buffer_waiting[1];
  assign scan_start = (buffer_waiting != '0) && !write_hold && (!fetch_q.active || fetch_last);

  always_comb begin
    fetch_d = fetch_q;
    if (scan_start) begin
      fetch_d = '{active: 1'b1, cycle: '0, buffer: scan_buffer_next};
    end else if (fetch_q.active) begin
      fetch_d.cycle = fetch_q.cycle + 1'b1;
      if (fetch_last) fetch_d.active = 1'b0;
    end
  end

  lul_tmr_reg #(
      .T         (fetch_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_fetch (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (scan_start || fetch_q.active),
      .refresh_i (refresh_i),
      .d_i       (fetch_d),
      .q_o       (fetch_q)
  );

  assign fetch_stored = event_q[fetch_q.buffer].data.hits[{fetch_q.cycle, 2'b00}+:RecordsPerWord];
  assign fetch_check  = event_q[fetch_q.buffer].hit_check[{fetch_q.cycle, 2'b00}+:RecordsPerWord];
  assign fetch_mask   = event_mask[fetch_q.buffer][{fetch_q.cycle, 2'b00}+:RecordsPerWord];

  always_comb begin
    fetch_error = header_error[fetch_q.buffer];
    for (int k = 0; k < RecordsPerWord; k++) begin
      fetch_straw[k] = fetch_hits[k].straw;
      fetch_ht[k]    = fetch_hits[k].ht;
      if (fetch_mask[k] && (^fetch_hits[k])) fetch_error = 1'b1;
    end
  end

  always_comb begin
    compare_d       = compare_q;
    compare_d.valid = fetch_q.active;
    if (fetch_q.active) begin
      compare_d.cycle  = fetch_q.cycle;
      compare_d.buffer = fetch_q.buffer;
      compare_d.error  = fetch_error;
    end
  end

  lul_tmr_reg #(
      .T         (compare_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_compare (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (fetch_q.active || compare_valid_q),
      .refresh_i (refresh_i),
      .d_i       (compare_d),
      .q_o       (compare_q)
  );

  assign {compare_valid_q, compare_cycle_q, compare_buffer_q, compare_error_q} = compare_q;

  always_ff @(posedge data_clk) begin
    if (fetch_q.active) begin
      compare_straw_q <= fetch_straw;
      compare_ht_q    <= fetch_ht;
      compare_mask_q  <= fetch_mask;
    end
  end

  // ==========================================================================
  // Hit decode
  // ==========================================================================

  // Four hits are decoded for the scan and four for the write-out. A hit with
  // a double error leaves with its stored bits and a wrong parity, so the scan
  // discards the event and a record written out fails its check downstream.
  for (genvar k = 0; k < RecordsPerWord; k++) begin : g_hit_dec
    // the pad bits of the decoded words are zero and left unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HitDataBits-1:0] fetch_data;
    logic [HitDataBits-1:0] write_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                   fetch_double;
    logic                   write_double;

    lul_secded_dec #(
        .DataWidth(HitDataBits)
    ) u_fetch_dec (
        .code_i  ({fetch_check[k], (HitDataBits - HitBits)'(0), fetch_stored[k]}),
        .data_o  (fetch_data),
        /* verilator lint_off PINCONNECTEMPTY */
        .single_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .double_o(fetch_double)
    );

    lul_secded_dec #(
        .DataWidth(HitDataBits)
    ) u_write_dec (
        .code_i  ({write_check[k], (HitDataBits - HitBits)'(0), write_stored[k]}),
        .data_o  (write_data),
        /* verilator lint_off PINCONNECTEMPTY */
        .single_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .double_o(write_double)
    );

    assign fetch_hits[k] = fetch_double ? poisoned_hit(fetch_stored[k]) :
                                          lul_event_hit_t'(fetch_data[HitBits-1:0]);
    assign write_hits[k] = write_double ? poisoned_hit(write_stored[k]) :
                                          lul_event_hit_t'(write_data[HitBits-1:0]);
  end

  // ==========================================================================
  // Scan compare
  // ==========================================================================

  assign compare_first = compare_valid_q && (compare_cycle_q == '0);
  assign compare_last  = compare_valid_q && (compare_cycle_q == LastWord);

  // The cuts and the configuration error are taken with the first compare
  // and used at the tally, which comes before the first compare of the next
  // event.
  always_comb begin
    scan_d       = scan_q;
    scan_d.error = (scan_q.error && !compare_first) || compare_error_q;
    if (compare_first) begin
      scan_d.config_error = config_error_i;
      scan_d.min_hits     = (config_i.min_hits == '0) ? CountWidth'(1) : config_i.min_hits;
      scan_d.min_ht       = config_i.min_ht;
    end
  end

  lul_tmr_reg #(
      .T         (scan_t),
      .ResetValue(ScanReset),
      .CopyClocks(1'b1)
  ) u_scan (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (compare_valid_q),
      .refresh_i (refresh_i),
      .d_i       (scan_d),
      .q_o       (scan_q)
  );

  // Each road keeps slope x 4 x group in a register that steps with the
  // fetch, so the compare adds no multiple of the group number.
  for (genvar r = 0; r < RoadCount; r++) begin : g_road
    position_t                    slope;
    position_t                    shift_q;
    bound_t                       lower;
    bound_t                       upper;
    group_mask_t                  match;
    logic        [CountWidth-1:0] hit_count_q;
    logic        [CountWidth-1:0] ht_count_q;

    assign slope = slope_of(road_table[r].slope);
    assign lower = lower_bound(road_table[r].base, road_table[r].half_width);
    assign upper = upper_bound(road_table[r].base, road_table[r].half_width);

    always_ff @(posedge data_clk) begin
      if (fetch_q.active) begin
        shift_q <= (fetch_q.cycle == '0) ? '0 : shift_q + (slope <<< 2);
      end
    end

    for (genvar k = 0; k < RecordsPerWord; k++) begin : g_layer
      position_t offset;

      assign offset = straw_position(compare_straw_q[k]) - shift_q - slope * position_t'(k);
      assign match[k] = compare_mask_q[k] && road_usable[r] && in_window(offset, lower, upper);
    end

    always_ff @(posedge data_clk) begin
      if (compare_valid_q) begin
        hit_count_q <= (compare_first ? '0 : hit_count_q) + CountWidth'(group_count(match));
        ht_count_q <= (compare_first ? '0 : ht_count_q) + CountWidth'(group_count(
            match & compare_ht_q
        ));
      end
    end

    // An entry that fails its parity by the tally is never a candidate.
    assign tally_pass[r] = (hit_count_q >= scan_q.min_hits) && (ht_count_q >= scan_q.min_ht) &&
                           road_usable[r];
  end

  // ==========================================================================
  // Scan tally and result
  // ==========================================================================

  assign tally_d = '{valid: compare_last, buffer: compare_buffer_q};

  lul_tmr_reg #(
      .T         (tally_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_tally (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (compare_last || tally_q.valid),
      .refresh_i (refresh_i),
      .d_i       (tally_d),
      .q_o       (tally_q)
  );

  assign result_discard = result_q.valid && (result_q.error || !result_q.any);
  assign transfer = result_q.valid && !result_q.error && result_q.any && writer_free;
  assign result_leave = result_discard || transfer;

  // The first road and the emptiness of the pass mask are found here, so the
  // write-out takes them from a register.
  always_comb begin
    result_d = result_q;
    if (tally_q.valid) begin
      result_d = '{
          valid: 1'b1,
          buffer: tally_q.buffer,
          error: scan_q.error || buffer_lost_q[tally_q.buffer] || edge_lost,
          config_error: scan_q.config_error,
          any: (tally_pass != '0),
          road: lowest_road(tally_pass),
          pass: tally_pass
      };
    end else if (result_leave) begin
      result_d.valid = 1'b0;
    end
  end

  lul_tmr_reg #(
      .T         (result_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_result (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (tally_q.valid || result_leave),
      .refresh_i (refresh_i),
      .d_i       (result_d),
      .q_o       (result_q)
  );

  // ==========================================================================
  // Write-out select
  // ==========================================================================

  assign write_last_word = write_q.active && (write_q.word == LastWord);
  assign write_finish    = write_last_word && !write_q.more;
  assign writer_free     = !write_q.active || write_finish;

  always_comb begin
    write_d           = write_q;
    write_d.more      = (write_q.pending != '0);
    write_d.next_road = lowest_road(write_q.pending);
    write_d.word      = write_q.word + 1'b1;
    if (transfer) begin
      write_d.active       = 1'b1;
      write_d.buffer       = result_q.buffer;
      write_d.config_error = result_q.config_error;
      write_d.road         = result_q.road;
      write_d.word         = '0;
      write_d.pending      = result_q.pass & ~road_bit(result_q.road);
    end else if (write_last_word) begin
      write_d.active  = write_q.more;
      write_d.road    = write_q.next_road;
      write_d.pending = write_q.pending & ~road_bit(write_q.next_road);
    end
  end

  lul_tmr_reg #(
      .T         (write_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_write (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (transfer || write_q.active),
      .refresh_i (refresh_i),
      .d_i       (write_d),
      .q_o       (write_q)
  );

  // Matched layers of the current road are recomputed four at a time, so the
  // scan counters are free for the other buffer. The road entry and the hit
  // group are registered here and used by the emit stage.
  assign write_entry  = road_table[write_q.road];
  assign write_stored = event_q[write_q.buffer].data.hits[{write_q.word, 2'b00}+:RecordsPerWord];
  assign write_check  = event_q[write_q.buffer].hit_check[{write_q.word, 2'b00}+:RecordsPerWord];

  always_comb begin
    emit_d = '{
        valid: write_q.active,
        word: write_q.word,
        usable: emit_q.usable,
        config_error: write_q.config_error
    };
    if (write_q.active && (write_q.word == '0)) begin
      emit_d.usable = write_entry.enable && !(^write_entry);
    end
  end

  lul_tmr_reg #(
      .T         (emit_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_emit (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (write_q.active || emit_q.valid),
      .refresh_i (refresh_i),
      .d_i       (emit_d),
      .q_o       (emit_q)
  );

  always_ff @(posedge data_clk) begin
    if (write_q.active) begin
      emit_mask_q <= event_mask[write_q.buffer][{write_q.word, 2'b00}+:RecordsPerWord];
      for (int k = 0; k < RecordsPerWord; k++) begin
        emit_straw_q[k]  <= write_hits[k].straw;
        emit_record_q[k] <= record_of(write_hits[k]);
      end
      emit_fault_q <= ((write_q.word != '0) && emit_fault_q) || header_error[write_q.buffer] ||
                      buffer_lost_q[write_q.buffer];
    end
  end

  // The window of each of the four layers moves by 4 x slope a word. The
  // road and the corrected crossing get their parity as they are taken, so
  // that an upset of these registers fails the header check.
  always_ff @(posedge data_clk) begin
    if (write_q.active && (write_q.word == '0)) begin
      emit_road_q            <= write_q.road;
      emit_road_parity_q     <= ^write_q.road;
      emit_crossing_q        <= event_crossing[write_q.buffer];
      emit_crossing_parity_q <= ^event_crossing[write_q.buffer];
      emit_step_q            <= slope_of(write_entry.slope) <<< 2;
      for (int k = 0; k < RecordsPerWord; k++) begin
        emit_low_q[k] <= position_t'({lower_bound(write_entry.base, write_entry.half_width),
                                      4'b0000}) + slope_of(write_entry.slope) * position_t'(k);
        emit_high_q[k] <= position_t'({upper_bound(write_entry.base, write_entry.half_width),
                                       4'b0000}) + slope_of(write_entry.slope) * position_t'(k);
      end
    end else if (write_q.active) begin
      for (int k = 0; k < RecordsPerWord; k++) begin
        emit_low_q[k]  <= emit_low_q[k] + emit_step_q;
        emit_high_q[k] <= emit_high_q[k] + emit_step_q;
      end
    end
  end

  // ==========================================================================
  // Write-out emit
  // ==========================================================================

  assign emit_first = emit_q.valid && (emit_q.word == '0);
  assign emit_last  = emit_q.valid && (emit_q.word == LastWord);

  for (genvar k = 0; k < RecordsPerWord; k++) begin : g_record
    position_t position;

    assign position = straw_position(emit_straw_q[k]);
    assign emit_match[k] = emit_mask_q[k] && (position >= emit_low_q[k]) &&
                           (position <= emit_high_q[k]);
    assign emit_records[k] = emit_match[k] ? emit_record_q[k] : '0;
  end

  // The mask parity is kept beside the mask, so an upset of mask_q fails the
  // header check downstream.
  always_ff @(posedge data_clk) begin
    if (emit_q.valid && !emit_last) begin
      mask_q[{emit_q.word, 2'b00}+:RecordsPerWord] <= emit_match;
      mask_parity_q <= (!emit_first && mask_parity_q) ^ (^emit_match);
    end
  end

  // The parity is built from the carried bits. After a failed event header
  // check it is made wrong for the fields as sent, so the sequencer aborts the
  // road with the input error; flipping the carried parity instead would
  // cancel when the failed field is also a carried one.
  always_comb begin
    logic carried;
    emit_header              = '0;
    emit_header.crossing     = emit_crossing_q;
    emit_header.road         = emit_road_q;
    emit_header.mask         = {emit_match, mask_q};
    emit_header.hit_count    = mask_count(emit_header.mask);
    emit_header.config_error = emit_q.config_error;
    carried = emit_crossing_parity_q ^ emit_road_parity_q ^ mask_parity_q ^ (^emit_match) ^
              (^emit_header.hit_count) ^ emit_q.config_error;
    emit_header.parity = emit_fault_q ? !(^emit_header) : carried;
  end

  // ==========================================================================
  // Candidate output
  // ==========================================================================

  // A road whose entry failed its parity by the first word is not written.
  always_comb begin
    cand_d       = cand_q;
    cand_d.valid = emit_q.valid && emit_q.usable;
    if (emit_q.valid) begin
      cand_d.first = emit_first;
      cand_d.last  = emit_last;
      cand_d.word  = emit_q.word;
    end
  end

  lul_tmr_reg #(
      .T         (cand_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_cand (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (emit_q.valid || cand_q.valid),
      .refresh_i (refresh_i),
      .d_i       (cand_d),
      .q_o       (cand_q)
  );

  always_ff @(posedge data_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_records_q <= '0;
    end else if (emit_q.valid) begin
      cand_records_q <= emit_records;
    end
  end

  always_ff @(posedge data_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_header_q <= '0;
    end else if (emit_last) begin
      cand_header_q <= emit_header;
    end
  end

  // A marked header gets the parity that fails over its fields as sent.
  always_comb begin
    cand_header = cand_header_q;
    if (cand_lost_q || edge_lost) begin
      cand_header.parity = 1'b0;
      cand_header.parity = !(^cand_header);
    end
  end

  assign cand_write_o = '{
          valid: cand_q.valid,
          first: cand_q.first,
          last: cand_q.last,
          word: cand_q.word,
          records: cand_records_q,
          header: cand_header
      };

  // ==========================================================================
  // Status
  // ==========================================================================

  assign event_parity_o = result_q.valid && result_q.error;
  assign loss_o = result_q.valid && result_q.error;
  assign road_parity_o = compare_first && road_error_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  road_write_t road_write_held_q;
  logic        road_write_waiting_q;
  word_t       cand_word_next_q;
  lul_road_t   scan_table_q         [Buffers][RoadCount];
  event_t      written_event_q      [Buffers];
  logic [RecordsPerWord-1:0] fetch_double;
  logic [RecordsPerWord-1:0] write_double;
  logic                      copy_load;

  // events as written, beside their codes
  always_ff @(posedge clk_i) begin
    if (fill) written_event_q[fill_buffer] <= event_i;
  end

  for (genvar k = 0; k < RecordsPerWord; k++) begin : g_double
    assign fetch_double[k] = g_hit_dec[k].fetch_double;
    assign write_double[k] = g_hit_dec[k].write_double;
  end

  assign copy_load = buffer_update || scan_start || fetch_q.active || compare_valid_q ||
                     tally_q.valid || result_leave || transfer || write_q.active || emit_q.valid ||
                     cand_q.valid;

  // entries each buffer's scan used
  always_ff @(posedge clk_i) begin
    if (compare_first) scan_table_q[compare_buffer_q] <= road_table;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      road_write_waiting_q <= 1'b0;
      road_write_held_q    <= '0;
    end else if (road_write_i.valid || road_write_waiting_q) begin
      road_write_waiting_q <= road_write_i.valid && !road_write_ready_o;
      road_write_held_q    <= road_write_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_word_next_q <= '0;
    end else if (cand_q.valid) begin
      cand_word_next_q <= cand_q.word + 1'b1;
    end
  end

  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  // every load enable of a register on data_clk
  a_gate_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill || road_write || fetch_q.active || compare_valid_q || write_q.active ||
      emit_q.valid |-> data_enable)
  else $error("lul_road_builder: a gated register loads while its gate is closed");

  // A scan is held back only while the other buffer is in the pipeline, so
  // at most one event waits and events are scanned in arrival order.
  a_one_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_waiting != 2'b11)
  else $error("lul_road_builder: both buffers waiting");

  a_fetch_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_q.active |-> buffer_state[fetch_q.buffer] == BufferScan)
  else $error("lul_road_builder: fetched buffer not owned by the scan");

  a_compare_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compare_valid_q |-> buffer_state[compare_buffer_q] == BufferScan)
  else $error("lul_road_builder: compared buffer not owned by the scan");

  a_result_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_q.valid |-> buffer_state[result_q.buffer] == BufferScan)
  else $error("lul_road_builder: scan result without its buffer");

  a_result_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tally_q.valid |-> !result_q.valid || result_leave)
  else $error("lul_road_builder: scan result overwritten");

  a_write_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_q.active |-> buffer_state[write_q.buffer] == BufferWrite)
  else $error("lul_road_builder: written buffer not owned by the write-out");

  a_next_road :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_last_word |-> (write_q.more == (write_q.pending != '0)) &&
                          (!write_q.more || (write_q.next_road == lowest_road(write_q.pending))))
  else $error("lul_road_builder: next road not settled at the last word");

  a_table_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      road_write |-> !scan_running &&
                     !(result_q.valid && result_q.pass[road_write_i.index]) &&
                     !(write_q.active && (write_q.pending[road_write_i.index] ||
                                          (write_q.road == road_write_i.index))))
  else $error("lul_road_builder: road %0d written during its scan or write-out",
              road_write_i.index);

  // An upset entry fails its parity and is not written out, so it is let
  // through here.
  a_entry_of_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_q.active && (write_q.word == '0) && !(^write_entry) |->
      write_entry == scan_table_q[write_q.buffer][write_q.road])
  else $error("lul_road_builder: road %0d written out with an entry its scan did not use",
              write_q.road);

  a_road_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      road_write_waiting_q |-> road_write_i == road_write_held_q)
  else $error("lul_road_builder: road write withdrawn or changed before it was taken");

  a_word_marks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_q.valid |-> (cand_q.first == (cand_q.word == '0)) &&
                       (cand_q.last == (cand_q.word == LastWord)))
  else $error("lul_road_builder: first or last on the wrong word");

  a_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_q.valid && !cand_q.first |-> cand_q.word == cand_word_next_q)
  else $error("lul_road_builder: candidate words out of order");

  a_word_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_q.valid && !cand_q.last |=> cand_q.valid)
  else $error("lul_road_builder: idle cycle inside a candidate");

  // A buffered word read with at most one flipped bit is the word written.
  a_tag_corrected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_q.active && !header_error[fetch_q.buffer] |->
      event_crossing[fetch_q.buffer] == written_event_q[fetch_q.buffer].crossing &&
      event_mask[fetch_q.buffer] == written_event_q[fetch_q.buffer].mask)
  else $error("lul_road_builder: crossing or mask of buffer %0d read wrong", fetch_q.buffer);

  // A hit with a double error never passes its parity.
  a_fetch_double :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_q.active && ((fetch_double & fetch_mask) != '0) |-> fetch_error)
  else $error("lul_road_builder: a double error in group %0d passes the scan", fetch_q.cycle);

  for (genvar k = 0; k < RecordsPerWord; k++) begin : g_hit_check
    logic [LayerWidth-1:0] fetch_layer;
    logic [LayerWidth-1:0] write_layer;

    assign fetch_layer = {fetch_q.cycle, 2'(k)};
    assign write_layer = {write_q.word, 2'(k)};

    a_fetch_corrected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetch_q.active && written_event_q[fetch_q.buffer].mask[fetch_layer] &&
        !fetch_double[k] |-> fetch_hits[k] == written_event_q[fetch_q.buffer].hits[fetch_layer])
    else $error("lul_road_builder: hit of layer %0d read wrong for the scan", fetch_layer);

    a_write_corrected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_q.active && written_event_q[write_q.buffer].mask[write_layer] &&
        !write_double[k] |-> write_hits[k] == written_event_q[write_q.buffer].hits[write_layer])
    else $error("lul_road_builder: hit of layer %0d read wrong for the write-out", write_layer);

    a_write_double :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_q.active && write_double[k] |-> ^write_hits[k])
    else $error("lul_road_builder: hit of layer %0d with a double error passes its parity",
                write_layer);
  end

  // Every load behind the roots falls in a cycle in which they are open.
  a_root_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_enable || copy_load |-> wake_voted || event_valid_i || road_write_i.valid)
  else $error("lul_road_builder: a load while the roots are closed");

  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
