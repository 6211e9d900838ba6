// ============================================================================
// lul_road_builder.sv : road table, event scan and candidate write-out
// ============================================================================

module lul_road_builder
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg = LulCfgBarrel
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            event_valid_i,
    input  lul_event_t                      event_i,
    output logic                            event_ready_o,
    input  lul_road_write_t                 road_write_i,
    output logic                            road_write_ready_o,
    input  logic            [RoadWidth-1:0] road_read_index_i,
    output lul_road_t                       road_read_o,
    // only min_hits and min_ht are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lul_config_t                     config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lul_cand_write_t                 cand_write_o,
    output logic                            event_parity_o,
    output logic                            road_parity_o,
    output logic                            loss_o,
    output logic                            busy_o
);

  localparam int unsigned RoadCount = Cfg.roads;
  localparam int unsigned Buffers = 2;
  localparam int unsigned WordWidth = $clog2(RecordWords);
  localparam int unsigned PositionWidth = 16;
  localparam int unsigned BoundWidth = PositionWidth - 4;
  localparam int unsigned HeldMaskBits = (RecordWords - 1) * RecordsPerWord;
  localparam logic [WordWidth-1:0] LastWord = WordWidth'(RecordWords - 1);

  typedef logic signed [PositionWidth-1:0] position_t;
  typedef logic signed [BoundWidth-1:0] bound_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [RoadCount-1:0] road_mask_t;
  typedef logic [RecordsPerWord-1:0] group_mask_t;
  typedef logic [RecordsPerWord-1:0][StrawWidth-1:0] group_straw_t;
  typedef lul_event_hit_t [RecordsPerWord-1:0] hit_group_t;

  typedef enum logic [1:0] {
    BufferFree,
    BufferWait,
    BufferScan,
    BufferWrite
  } buffer_state_e;

  // ==========================================================================
  // Road arithmetic
  // ==========================================================================

  function automatic position_t slope_of(logic [7:0] slope);
    return position_t'({{(PositionWidth - 8) {slope[7]}}, slope});
  endfunction

  // slope x 4 x group, in 1/16 straw, by shifts and adds
  function automatic position_t group_shift(logic [7:0] slope, word_t group);
    position_t shift;
    shift = '0;
    for (int b = 0; b < WordWidth; b++) begin
      if (group[b]) shift = shift + (slope_of(slope) <<< (b + 2));
    end
    return shift;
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
  function automatic logic in_window(logic [7:0] slope, position_t shift,
                                     logic [StrawWidth-1:0] straw, logic [1:0] position,
                                     bound_t lower, bound_t upper);
    position_t a;
    bound_t    whole;
    logic      fraction;
    a        = position_t'({straw, 4'b0000}) - shift - slope_of(slope) * position_t'(position);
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

  function automatic logic [RoadWidth-1:0] lowest_road(road_mask_t roads);
    logic [RoadWidth-1:0] road;
    road = '0;
    for (int r = RoadCount - 1; r >= 0; r--) begin
      if (roads[r]) road = RoadWidth'(r);
    end
    return road;
  endfunction

  // The record parity is carried over from the hit parity, not regenerated,
  // so an upset in the buffer after the scan still fails downstream checks.
  function automatic lul_record_t record_of(lul_event_hit_t hit);
    lul_record_t record;
    record.parity = hit.parity ^ (^hit.straw);
    record.ht     = hit.ht;
    record.tot    = hit.tot;
    record.drift  = hit.drift;
    return record;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  lul_event_t                           event_q          [  Buffers];
  buffer_state_e                        buffer_state_q   [  Buffers];
  buffer_state_e                        buffer_state_d   [  Buffers];
  logic             [      Buffers-1:0] buffer_waiting;
  logic                                 fill;
  logic                                 fill_buffer;
  logic                                 buffer_update;

  lul_road_t                            road_table       [RoadCount];
  road_mask_t                           road_usable;
  road_mask_t                           road_corrupt;
  logic                                 road_write;
  logic                                 write_hold;

  logic                                 fetch_active_q;
  word_t                                fetch_cycle_q;
  logic                                 fetch_buffer_q;
  logic                                 fetch_last;
  logic                                 scan_start;
  logic                                 scan_buffer_next;
  hit_group_t                           fetch_hits;
  group_mask_t                          fetch_mask;
  group_straw_t                         fetch_straw;
  group_mask_t                          fetch_ht;
  logic                                 fetch_error;

  logic                                 compare_valid_q;
  word_t                                compare_cycle_q;
  logic                                 compare_buffer_q;
  group_straw_t                         compare_straw_q;
  group_mask_t                          compare_ht_q;
  group_mask_t                          compare_mask_q;
  logic                                 compare_error_q;
  logic                                 compare_first;
  logic                                 compare_last;
  logic                                 scan_error_q;
  logic             [   CountWidth-1:0] min_hits_q;
  logic             [   CountWidth-1:0] min_ht_q;

  logic                                 tally_valid_q;
  logic                                 tally_buffer_q;
  road_mask_t                           tally_pass;

  logic                                 result_valid_q;
  logic                                 result_buffer_q;
  logic                                 result_error_q;
  road_mask_t                           result_pass_q;
  logic                                 result_discard;
  logic                                 result_leave;

  logic                                 write_active_q;
  logic                                 write_buffer_q;
  logic             [    RoadWidth-1:0] write_road_q;
  word_t                                write_word_q;
  road_mask_t                           pending_q;
  logic                                 writer_free;
  logic                                 write_last_word;
  logic                                 write_finish;
  logic                                 transfer;
  road_mask_t                           next_source;
  logic             [    RoadWidth-1:0] next_road;
  hit_group_t                           write_hits;
  lul_road_t                            write_entry;

  logic                                 emit_valid_q;
  word_t                                emit_word_q;
  logic             [    RoadWidth-1:0] emit_road_q;
  logic             [CrossingWidth-1:0] emit_crossing_q;
  logic             [              7:0] emit_slope_q;
  bound_t                               emit_lower_q;
  bound_t                               emit_upper_q;
  logic                                 emit_usable_q;
  group_straw_t                         emit_straw_q;
  lul_record_word_t                     emit_record_q;
  group_mask_t                          emit_mask_q;
  logic                                 emit_first;
  logic                                 emit_last;
  position_t                            emit_shift;
  group_mask_t                          emit_match;
  lul_record_word_t                     emit_records;
  logic             [ HeldMaskBits-1:0] mask_q;
  logic             [   CountWidth-1:0] count_q;
  lul_header_t                          emit_header;

  logic                                 cand_valid_q;
  logic                                 cand_first_q;
  logic                                 cand_last_q;
  word_t                                cand_word_q;
  lul_record_word_t                     cand_records_q;
  lul_header_t                          cand_header_q;

  logic                                 busy_q;
  logic                                 busy_d;

  // ==========================================================================
  // Event buffers
  // ==========================================================================

  assign event_ready_o = (buffer_state_q[0] == BufferFree) || (buffer_state_q[1] == BufferFree);
  assign fill          = event_valid_i && event_ready_o;
  assign fill_buffer   = (buffer_state_q[0] != BufferFree);

  always_ff @(posedge clk_i) begin
    if (fill) event_q[fill_buffer] <= event_i;
  end

  // buffer ownership
  always_comb begin
    for (int b = 0; b < Buffers; b++) buffer_state_d[b] = buffer_state_q[b];
    if (fill) buffer_state_d[fill_buffer] = BufferWait;
    if (scan_start) buffer_state_d[scan_buffer_next] = BufferScan;
    if (result_discard) buffer_state_d[result_buffer_q] = BufferFree;
    if (transfer) buffer_state_d[result_buffer_q] = BufferWrite;
    if (write_finish) buffer_state_d[write_buffer_q] = BufferFree;
  end

  assign buffer_update = fill || scan_start || result_discard || transfer || write_finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < Buffers; b++) buffer_state_q[b] <= BufferFree;
    end else if (buffer_update) begin
      for (int b = 0; b < Buffers; b++) buffer_state_q[b] <= buffer_state_d[b];
    end
  end

  for (genvar b = 0; b < Buffers; b++) begin : g_waiting
    assign buffer_waiting[b] = (buffer_state_q[b] == BufferWait);
  end

  // ==========================================================================
  // Road table
  // ==========================================================================

  // The table must stay constant from the start of a scan to the end of its
  // write-out, because the write-out recomputes the matched layers.
  assign road_write_ready_o = !fetch_active_q && !compare_valid_q && !tally_valid_q &&
                              !result_valid_q && !write_active_q;
  assign road_write = road_write_i.valid && road_write_ready_o;
  assign write_hold = road_write_i.valid && !road_write_ready_o;

  for (genvar r = 0; r < RoadCount; r++) begin : g_table
    lul_road_t entry_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q <= '0;
      end else if (road_write && (road_write_i.index == RoadWidth'(r))) begin
        entry_q <= road_write_i.entry;
      end
    end

    assign road_table[r]   = entry_q;
    assign road_corrupt[r] = ^entry_q;
    assign road_usable[r]  = entry_q.enable && !road_corrupt[r];
  end

  assign road_read_o = road_table[road_read_index_i];

  // ==========================================================================
  // Scan fetch
  // ==========================================================================

  // One group of four hits is registered a cycle ahead of its compare. The
  // next scan may start in the last fetch cycle, and its result register is
  // free by then because a third event would need a third buffer.
  assign fetch_last = fetch_active_q && (fetch_cycle_q == LastWord);
  assign scan_buffer_next = buffer_waiting[1];
  assign scan_start = (buffer_waiting != '0) && !write_hold && (!fetch_active_q || fetch_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_cycle_q  <= '0;
      fetch_buffer_q <= 1'b0;
    end else if (scan_start) begin
      fetch_active_q <= 1'b1;
      fetch_cycle_q  <= '0;
      fetch_buffer_q <= scan_buffer_next;
    end else if (fetch_active_q) begin
      fetch_cycle_q <= fetch_cycle_q + 1'b1;
      if (fetch_last) fetch_active_q <= 1'b0;
    end
  end

  assign fetch_hits = event_q[fetch_buffer_q].hits[{fetch_cycle_q, 2'b00}+:RecordsPerWord];
  assign fetch_mask = event_q[fetch_buffer_q].mask[{fetch_cycle_q, 2'b00}+:RecordsPerWord];

  always_comb begin
    fetch_error = 1'b0;
    for (int k = 0; k < RecordsPerWord; k++) begin
      fetch_straw[k] = fetch_hits[k].straw;
      fetch_ht[k]    = fetch_hits[k].ht;
      if (fetch_mask[k] && (^fetch_hits[k])) fetch_error = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else if (fetch_active_q || compare_valid_q) begin
      compare_valid_q <= fetch_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_active_q) begin
      compare_cycle_q  <= fetch_cycle_q;
      compare_buffer_q <= fetch_buffer_q;
      compare_straw_q  <= fetch_straw;
      compare_ht_q     <= fetch_ht;
      compare_mask_q   <= fetch_mask;
      compare_error_q  <= fetch_error;
    end
  end

  // ==========================================================================
  // Scan compare
  // ==========================================================================

  assign compare_first = compare_valid_q && (compare_cycle_q == '0);
  assign compare_last  = compare_valid_q && (compare_cycle_q == LastWord);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_error_q <= 1'b0;
    end else if (compare_valid_q) begin
      scan_error_q <= (scan_error_q && !compare_first) || compare_error_q;
    end
  end

  // The cuts are taken with the first compare and used at the tally, which
  // comes before the first compare of the next event.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_hits_q <= CountWidth'(1);
      min_ht_q   <= '0;
    end else if (compare_first) begin
      min_hits_q <= (config_i.min_hits == '0) ? CountWidth'(1) : config_i.min_hits;
      min_ht_q   <= config_i.min_ht;
    end
  end

  // per-road counts
  for (genvar r = 0; r < RoadCount; r++) begin : g_road
    position_t                    shift;
    bound_t                       lower;
    bound_t                       upper;
    group_mask_t                  match;
    logic        [CountWidth-1:0] hit_count_q;
    logic        [CountWidth-1:0] ht_count_q;

    assign shift = group_shift(road_table[r].slope, compare_cycle_q);
    assign lower = lower_bound(road_table[r].base, road_table[r].half_width);
    assign upper = upper_bound(road_table[r].base, road_table[r].half_width);

    for (genvar k = 0; k < RecordsPerWord; k++) begin : g_layer
      assign match[k] = compare_mask_q[k] && road_usable[r] && in_window(
          road_table[r].slope, shift, compare_straw_q[k], 2'(k), lower, upper
      );
    end

    always_ff @(posedge clk_i) begin
      if (compare_valid_q) begin
        hit_count_q <= (compare_first ? '0 : hit_count_q) + CountWidth'(group_count(match));
        ht_count_q <= (compare_first ? '0 : ht_count_q) + CountWidth'(group_count(
            match & compare_ht_q
        ));
      end
    end

    assign tally_pass[r] = (hit_count_q >= min_hits_q) && (ht_count_q >= min_ht_q);
  end

  // ==========================================================================
  // Scan tally and result
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_valid_q  <= 1'b0;
      tally_buffer_q <= 1'b0;
    end else if (compare_last || tally_valid_q) begin
      tally_valid_q  <= compare_last;
      tally_buffer_q <= compare_buffer_q;
    end
  end

  assign result_discard = result_valid_q && (result_error_q || (result_pass_q == '0));
  assign transfer = result_valid_q && !result_error_q && (result_pass_q != '0) && writer_free;
  assign result_leave = result_discard || transfer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q  <= 1'b0;
      result_buffer_q <= 1'b0;
      result_error_q  <= 1'b0;
      result_pass_q   <= '0;
    end else if (tally_valid_q) begin
      result_valid_q  <= 1'b1;
      result_buffer_q <= tally_buffer_q;
      result_error_q  <= scan_error_q;
      result_pass_q   <= tally_pass;
    end else if (result_leave) begin
      result_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Write-out select
  // ==========================================================================

  assign write_last_word = write_active_q && (write_word_q == LastWord);
  assign write_finish    = write_last_word && (pending_q == '0);
  assign writer_free     = !write_active_q || write_finish;

  assign next_source     = transfer ? result_pass_q : pending_q;
  assign next_road       = lowest_road(next_source);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_active_q <= 1'b0;
      write_buffer_q <= 1'b0;
      write_road_q   <= '0;
      write_word_q   <= '0;
      pending_q      <= '0;
    end else if (transfer || write_active_q) begin
      write_word_q <= transfer ? '0 : write_word_q + 1'b1;
      if (transfer) write_buffer_q <= result_buffer_q;
      if (transfer || write_last_word) begin
        write_active_q <= transfer || (pending_q != '0);
        write_road_q   <= next_road;
        pending_q      <= next_source & ~(road_mask_t'(1) << next_road);
      end
    end
  end

  // Matched layers of the current road are recomputed four at a time, so the
  // scan counters are free for the other buffer. The road entry and the hit
  // group are registered here and used by the emit stage.
  assign write_entry = road_table[write_road_q];
  assign write_hits  = event_q[write_buffer_q].hits[{write_word_q, 2'b00}+:RecordsPerWord];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_valid_q <= 1'b0;
    end else if (write_active_q || emit_valid_q) begin
      emit_valid_q <= write_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_active_q) begin
      emit_word_q <= write_word_q;
      emit_mask_q <= event_q[write_buffer_q].mask[{write_word_q, 2'b00}+:RecordsPerWord];
      for (int k = 0; k < RecordsPerWord; k++) begin
        emit_straw_q[k]  <= write_hits[k].straw;
        emit_record_q[k] <= record_of(write_hits[k]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_active_q && (write_word_q == '0)) begin
      emit_road_q     <= write_road_q;
      emit_crossing_q <= event_q[write_buffer_q].crossing;
      emit_slope_q    <= write_entry.slope;
      emit_lower_q    <= lower_bound(write_entry.base, write_entry.half_width);
      emit_upper_q    <= upper_bound(write_entry.base, write_entry.half_width);
      emit_usable_q   <= write_entry.enable && !(^write_entry);
    end
  end

  // ==========================================================================
  // Write-out emit
  // ==========================================================================

  assign emit_first = emit_valid_q && (emit_word_q == '0);
  assign emit_last  = emit_valid_q && (emit_word_q == LastWord);
  assign emit_shift = group_shift(emit_slope_q, emit_word_q);

  for (genvar k = 0; k < RecordsPerWord; k++) begin : g_record
    assign emit_match[k] = emit_mask_q[k] && emit_usable_q && in_window(
        emit_slope_q, emit_shift, emit_straw_q[k], 2'(k), emit_lower_q, emit_upper_q
    );
    assign emit_records[k] = emit_match[k] ? emit_record_q[k] : '0;
  end

  always_ff @(posedge clk_i) begin
    if (emit_valid_q) begin
      count_q <= (emit_first ? '0 : count_q) + CountWidth'(group_count(emit_match));
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_valid_q && !emit_last) begin
      mask_q[{emit_word_q, 2'b00}+:RecordsPerWord] <= emit_match;
    end
  end

  always_comb begin
    emit_header = '0;
    emit_header.crossing = emit_crossing_q;
    emit_header.road = emit_road_q;
    emit_header.mask = {emit_match, mask_q};
    emit_header.hit_count = count_q + CountWidth'(group_count(emit_match));
    emit_header.parity    = ^{emit_header.hit_count, emit_header.mask, emit_header.road,
                              emit_header.crossing};
  end

  // ==========================================================================
  // Candidate output
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else if (emit_valid_q || cand_valid_q) begin
      cand_valid_q <= emit_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_first_q   <= 1'b0;
      cand_last_q    <= 1'b0;
      cand_word_q    <= '0;
      cand_records_q <= '0;
    end else if (emit_valid_q) begin
      cand_first_q   <= emit_first;
      cand_last_q    <= emit_last;
      cand_word_q    <= emit_word_q;
      cand_records_q <= emit_records;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_header_q <= '0;
    end else if (emit_last) begin
      cand_header_q <= emit_header;
    end
  end

  assign cand_write_o = '{
          valid: cand_valid_q,
          first: cand_first_q,
          last: cand_last_q,
          word: cand_word_q,
          records: cand_records_q,
          header: cand_header_q
      };

  // ==========================================================================
  // Status
  // ==========================================================================

  assign event_parity_o = result_valid_q && result_error_q;
  assign loss_o = result_valid_q && result_error_q;
  assign road_parity_o = compare_first && (road_corrupt != '0);

  // The clock gate opens on busy_o, so it is a flop that covers every stage.
  assign busy_d = (buffer_state_d[0] != BufferFree) || (buffer_state_d[1] != BufferFree) ||
                  write_active_q || emit_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (busy_d != busy_q) begin
      busy_q <= busy_d;
    end
  end

  assign busy_o = busy_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  lul_road_write_t road_write_held_q;
  logic            road_write_waiting_q;
  word_t           cand_word_next_q;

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
    end else if (cand_valid_q) begin
      cand_word_next_q <= cand_word_q + 1'b1;
    end
  end

  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  a_busy_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (buffer_state_q[0] != BufferFree) || (buffer_state_q[1] != BufferFree) || emit_valid_q ||
      cand_valid_q |-> busy_o)
  else $error("lul_road_builder: work pending while not busy");

  // A scan is held back only while the other buffer is in the pipeline, so
  // at most one event waits and events are scanned in arrival order.
  a_one_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_waiting != 2'b11)
  else $error("lul_road_builder: both buffers waiting");

  a_fetch_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_active_q |-> buffer_state_q[fetch_buffer_q] == BufferScan)
  else $error("lul_road_builder: fetched buffer not owned by the scan");

  a_compare_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compare_valid_q |-> buffer_state_q[compare_buffer_q] == BufferScan)
  else $error("lul_road_builder: compared buffer not owned by the scan");

  a_result_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_q |-> buffer_state_q[result_buffer_q] == BufferScan)
  else $error("lul_road_builder: scan result without its buffer");

  a_result_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tally_valid_q |-> !result_valid_q || result_leave)
  else $error("lul_road_builder: scan result overwritten");

  a_write_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_active_q |-> buffer_state_q[write_buffer_q] == BufferWrite)
  else $error("lul_road_builder: written buffer not owned by the write-out");

  a_table_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      road_write |-> !fetch_active_q && !compare_valid_q && !tally_valid_q && !result_valid_q &&
                     !write_active_q)
  else $error("lul_road_builder: road table written during a scan or write-out");

  a_road_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      road_write_waiting_q |-> road_write_i == road_write_held_q)
  else $error("lul_road_builder: road write withdrawn or changed before it was taken");

  a_word_marks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_q |-> (cand_first_q == (cand_word_q == '0)) &&
                       (cand_last_q == (cand_word_q == LastWord)))
  else $error("lul_road_builder: first or last on the wrong word");

  a_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_q && !cand_first_q |-> cand_word_q == cand_word_next_q)
  else $error("lul_road_builder: candidate words out of order");

  a_word_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_q && !cand_last_q |=> cand_valid_q)
  else $error("lul_road_builder: idle cycle inside a candidate");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
