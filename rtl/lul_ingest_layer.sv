// ============================================================================
// lul_ingest_layer.sv : elastic FIFO and hit acceptance of one layer
// ============================================================================

module lul_ingest_layer #(
    parameter  int unsigned Depth      = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    root_clk_i,
    input  logic [             2:0] copy_root_clk_i,
    input  logic                    refresh_i,
    input  logic                    valid_i,
    input  lul_pkg::lul_hit_t       hit_i,
    input  lul_pkg::crossing_t      orbit_i,
    input  lul_pkg::crossing_t      open_i,
    input  lul_pkg::crossing_t      open_next_i,
    input  logic                    open_move_i,
    input  lul_pkg::crossing_t      counter_i,
    input  logic                    counter_low_i,
    input  logic                    close_i,
    input  logic                    lap_i,
    input  logic                    flush_i,
    input  logic                    clear_i,
    output logic                    entry_valid_o,
    output logic                    head_valid_o,
    output logic                    match_o,
    output logic                    hit_valid_o,
    output lul_pkg::lul_event_hit_t hit_o,
    output logic                    draining_o,
    output logic                    late_o,
    output logic                    order_o,
    output logic                    overflow_o,
    output logic                    discard_o,
    output logic                    flush_o,
    output logic                    ecc_error_o,
    output logic                    corrected_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  typedef logic [lul_pkg::HitCodeBits-1:0] code_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  // voted control state
  typedef struct packed {
    logic   head_valid;
    ptr_t   read_ptr;
    ptr_t   write_ptr;
    count_t drain;
  } control_t;

  if (Depth != (1 << PtrWidth)) begin : g_depth_check
    $error("lul_ingest_layer: Depth must be a power of two");
  end

  // ==========================================================================
  // Entry stage
  // ==========================================================================

  // The hit is registered as it arrives and judged in the next cycle. The
  // aligner runs its counter, closed pointer, closes and flushes one cycle
  // behind the ports as well, so the hit meets the state of the cycle in
  // which it was presented. The gate opens on the valid input itself,
  // because a root gate enabled a cycle ahead would miss the first hit after
  // an idle spell.
  logic              entry_valid_q;
  lul_pkg::lul_hit_t entry_hit_q;
  logic              entry_stage_clk;

  lul_clock_gate u_entry_gate (
      .clk_i        (clk_i),
      .enable_i     (valid_i || entry_valid_q || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (entry_stage_clk)
  );

  always_ff @(posedge entry_stage_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= valid_i;
    end
  end

  always_ff @(posedge entry_stage_clk) begin
    if (valid_i) entry_hit_q <= hit_i;
  end

  assign entry_valid_o = entry_valid_q;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // The oldest hit sits in head_code_q with its check bits, the others in the
  // store behind it. The store therefore holds at most Depth - 1 hits, so the
  // slot at the write pointer is always free. Every hit that arrives behind
  // a head is written there before it is judged, and only the pointer waits
  // for the acceptance compares, which keeps them off the wide write enables.
  control_t          control_q;
  control_t          control_d;
  logic              control_load;

  // each entry is written by its own block on its own gated clock
  // verilator lint_off MULTIDRIVEN
  code_t             storage_q    [Depth];
  // verilator lint_on MULTIDRIVEN
  code_t             head_code_q;
  code_t             push_code;
  code_t             store_code;
  // only the crossing of the next head is read
  // verilator lint_off UNUSEDSIGNAL
  lul_pkg::lul_hit_t store_hit;
  // verilator lint_on UNUSEDSIGNAL
  logic              store_double;
  lul_pkg::lul_hit_t head_hit;
  logic              head_single;
  logic              head_double;

  ptr_t              store_count;
  logic              store_empty;
  logic              head_valid;
  logic              empty;
  logic              full;
  count_t            count;
  count_t            drain;

  logic              push;
  logic              pop;
  logic              empty_after;
  logic              take_store;
  logic              store_push;
  logic              store_write;
  logic              head_load;
  logic              head_write_back;
  logic              cleared;
  logic              take;

  assign cleared     = clear_i && !flush_i;
  assign take        = entry_valid_q && !cleared;
  assign head_valid  = control_q.head_valid;
  assign drain       = control_q.drain;
  assign store_count = control_q.write_ptr - control_q.read_ptr;
  assign store_empty = (store_count == '0);

  assign empty       = !head_valid;
  assign full        = head_valid && (store_count == ptr_t'(Depth - 1));
  assign count       = count_t'(store_count) + count_t'(head_valid);

  // layer empty after this cycle's pop, so a pushed hit becomes the head
  assign empty_after = !head_valid || (pop && store_empty);
  assign take_store  = pop && !store_empty;
  assign store_push  = push && !empty_after;
  assign store_write = entry_valid_q && head_valid;
  assign head_load   = take_store || (entry_valid_q && empty_after);

  // A waiting head with a single-bit error takes its corrected word back, so
  // that a second upset of the word is again a single-bit error. It shares
  // the encoder with the arriving hit and waits for a cycle without one.
  assign head_write_back = head_valid && head_single && !pop && !entry_valid_q;

  assign head_valid_o = head_valid;

  // ==========================================================================
  // Operand isolation
  // ==========================================================================

  // The counter and N step every other cycle whether or not a hit is held.
  // The head compares see them only while a head is held, and the hit
  // compares only while the entry register holds a hit. The nets are kept,
  // because synthesis would otherwise fold the isolation into the logic
  // behind it.
  (* keep *) lul_pkg::crossing_t head_open_n;
  (* keep *) lul_pkg::crossing_t head_open_next;
  (* keep *) lul_pkg::crossing_t head_counter;
  (* keep *) logic               head_counter_low;
  (* keep *) lul_pkg::crossing_t hit_open_n;
  (* keep *) lul_pkg::crossing_t hit_open_next;
  (* keep *) lul_pkg::crossing_t hit_counter;
  (* keep *) logic               hit_counter_low;

  assign head_open_n      = control_q.head_valid ? open_i : '0;
  assign head_open_next   = control_q.head_valid ? open_next_i : '0;
  assign head_counter     = control_q.head_valid ? counter_i : '0;
  assign head_counter_low = control_q.head_valid && counter_low_i;

  assign hit_open_n       = entry_valid_q ? open_i : '0;
  assign hit_open_next    = entry_valid_q ? open_next_i : '0;
  assign hit_counter      = entry_valid_q ? counter_i : '0;
  assign hit_counter_low  = entry_valid_q && counter_low_i;

  // ==========================================================================
  // Layer clock
  // ==========================================================================

  // The gates of the entries, the head, the newest crossing and the stale
  // mark sit behind one gate of the layer on the data root of the ingest,
  // and the copy gates of the voted registers behind one gate per copy on
  // the copy roots, so an empty layer clocks four gates instead of
  // seventeen. Each of them opens on every enable of the gates behind it.
  // The copies never share a gate, because a missed edge there would drop a
  // load in all three.
  logic       layer_clk;
  logic       copy_open;
  logic [2:0] copy_clk;

  lul_clock_gate u_clock_gate_layer (
      .clk_i        (root_clk_i),
      .enable_i     (entry_valid_q || control_q.head_valid || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (layer_clk)
  );

  assign copy_open = entry_valid_q || control_q.head_valid || flush_i || clear_i || refresh_i ||
                     !rst_ni;

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy_gate
    lul_clock_gate u_clock_gate_copy (
        .clk_i        (copy_root_clk_i[copy]),
        .enable_i     (copy_open),
        .test_enable_i(1'b0),
        .clk_o        (copy_clk[copy])
    );
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  // The encoder takes the arriving hit, or the corrected head in a cycle
  // without one, and holds still otherwise.
  lul_pkg::lul_hit_t encode_data;

  assign encode_data = (head_valid && head_single && !entry_valid_q) ? head_hit : entry_hit_q;

  lul_secded_enc #(
      .DataWidth(32)
  ) u_enc (
      .data_i(encode_data),
      .code_o(push_code)
  );

  // Every entry and the head register sit behind their own gate and keep the
  // hold multiplexer, so an extra edge from an upset gate latch reloads the
  // word already held.
  logic [Depth-1:0] entry_write;
  logic [Depth-1:0] entry_clk;
  logic             head_clk;

  for (genvar k = 0; k < Depth; k++) begin : g_entry
    assign entry_write[k] = store_write && (control_q.write_ptr == ptr_t'(k));

    lul_clock_gate u_clock_gate_entry (
        .clk_i        (layer_clk),
        .enable_i     (entry_write[k]),
        .test_enable_i(1'b0),
        .clk_o        (entry_clk[k])
    );

    always_ff @(posedge entry_clk[k]) begin
      if (entry_write[k]) storage_q[k] <= push_code;
    end
  end

  assign store_code = storage_q[control_q.read_ptr];

  lul_clock_gate u_clock_gate_head (
      .clk_i        (layer_clk),
      .enable_i     (head_load || head_write_back),
      .test_enable_i(1'b0),
      .clk_o        (head_clk)
  );

  // A hit refused at an empty layer is loaded too, and stays invalid.
  always_ff @(posedge head_clk) begin
    if (head_load || head_write_back) head_code_q <= take_store ? store_code : push_code;
  end

  // The store decode serves the match of the next head only.
  lul_secded_dec #(
      .DataWidth(32)
  ) u_store_dec (
      .code_i  (store_code),
      .data_o  (store_hit),
      /* verilator lint_off PINCONNECTEMPTY */
      .single_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .double_o(store_double)
  );

  lul_secded_dec #(
      .DataWidth(32)
  ) u_head_dec (
      .code_i  (head_code_q),
      .data_o  (head_hit),
      .single_o(head_single),
      .double_o(head_double)
  );

  // ==========================================================================
  // Control state
  // ==========================================================================

  count_t drain_d;
  count_t count_next;

  always_comb begin
    count_next = count;
    if (push && !pop) count_next = count + 1'b1;
    if (pop && !push) count_next = count - 1'b1;
  end

  assign drain_d = flush_i ? count_next : drain - 1'b1;

  // A clear drops every entry that is not being drained, quietly and in
  // place. Entries still draining from an earlier flush stay ahead of it and
  // keep their pulses. A hit that fits in the cycle of the clear is not
  // pushed, so the clear only selects the base of the write pointer and the
  // push from the acceptance compares passes no extra multiplexer.
  count_t kept;
  ptr_t   kept_store;
  ptr_t   write_base;

  assign kept       = draining_o ? drain - 1'b1 : '0;
  assign kept_store = (kept > count_t'(1)) ? ptr_t'(kept - 1'b1) : '0;
  assign write_base = cleared ? control_q.read_ptr + ptr_t'(take_store) + kept_store
                              : control_q.write_ptr;

  always_comb begin
    control_d            = control_q;
    control_d.head_valid = (cleared ? (kept != '0) : !empty_after) || push;
    control_d.read_ptr   = control_q.read_ptr + ptr_t'(take_store);
    control_d.write_ptr  = write_base + ptr_t'(store_push);
    if (flush_i || draining_o) control_d.drain = drain_d;
  end

  // A hit that is refused reloads the same state. The entry valid bit stands
  // for the push in the enable, which would otherwise wait for the compares.
  assign control_load = entry_valid_q || pop || flush_i || clear_i;

  lul_tmr_reg #(
      .T         (control_t),
      .ResetValue(control_t'('0)),
      .CopyClocks(1'b1)
  ) u_control (
      .clk_i     (clk_i),
      .copy_clk_i(copy_clk),
      .rst_ni    (rst_ni),
      .enable_i  (control_load),
      .refresh_i (refresh_i),
      .d_i       (control_d),
      .q_o       (control_q)
  );

  // ==========================================================================
  // Head crossing against N
  // ==========================================================================

  // The match of the head against N and its uncorrectable flag are kept
  // registered for the cycle ahead. Every candidate head is compared with
  // both values N can take, and the pop and the move of N only select, so
  // the match count and the pop at a close start from flops.
  //
  // Both flags are voted, because an upset of the match would add a hit of
  // another crossing to an event with good parity. They are recomputed in
  // every cycle with a head or an arriving hit, so the enable has no term of
  // the close. An empty layer without a hit holds zero in both.
  typedef struct packed {
    logic uncorrectable;
    logic match;
  } head_flags_t;

  head_flags_t head_flags_q;
  head_flags_t head_flags_d;
  logic        head_flags_load;
  logic        match_q;
  logic        double_q;
  logic        head_stays;
  logic        head_open_d;
  logic        double_d;
  logic        hold_stay;
  logic        hold_move;
  logic        store_stay;
  logic        store_move;
  logic        bypass_stay;
  logic        bypass_move;

  assign hold_stay   = (head_hit.crossing == head_open_n);
  assign hold_move   = (head_hit.crossing == head_open_next);
  assign store_stay  = (store_hit.crossing == head_open_n);
  assign store_move  = (store_hit.crossing == head_open_next);
  assign bypass_stay = (entry_hit_q.crossing == hit_open_n);
  assign bypass_move = (entry_hit_q.crossing == hit_open_next);

  // The selects never wait for the acceptance of the arriving hit. When the
  // head neither stays nor comes from the store, only a pushed hit can
  // become the head.
  assign head_stays  = head_valid && !pop;

  always_comb begin
    if (take_store) begin
      head_open_d = open_move_i ? store_move : store_stay;
    end else if (head_stays) begin
      head_open_d = open_move_i ? hold_move : hold_stay;
    end else begin
      head_open_d = open_move_i ? bypass_move : bypass_stay;
    end
  end

  assign double_d                   = take_store ? store_double : head_stays && head_double;
  assign head_flags_d.match         = control_d.head_valid && !double_d && head_open_d;
  assign head_flags_d.uncorrectable = control_d.head_valid && double_d;
  assign head_flags_load            = head_valid || entry_valid_q || refresh_i;

  lul_tmr_reg #(
      .T         (head_flags_t),
      .ResetValue(head_flags_t'('0)),
      .CopyClocks(1'b1)
  ) u_head_flags (
      .clk_i     (clk_i),
      .copy_clk_i(copy_clk),
      .rst_ni    (rst_ni),
      .enable_i  (head_flags_load),
      .refresh_i (refresh_i),
      .d_i       (head_flags_d),
      .q_o       (head_flags_q)
  );

  assign match_q  = head_flags_q.match;
  assign double_q = head_flags_q.uncorrectable;

  // ==========================================================================
  // Window compares
  // ==========================================================================

  // Distances from N order crossings in the orbit as {c < N, c} does, so the
  // window checks compare crossings directly instead of forming distances.
  // counter_low_i is counter < N.
  function automatic logic not_after(lul_pkg::crossing_t crossing, logic crossing_low,
                                     lul_pkg::crossing_t limit, logic limit_low);
    return (limit_low && !crossing_low) || ((limit_low == crossing_low) && (crossing <= limit));
  endfunction

  // ==========================================================================
  // Head at a close
  // ==========================================================================

  // Under the acceptance rules a head that does not hold N lies in
  // (N, counter]. A head outside it can only come from an upset, and it is
  // marked stale one cycle later, so the compare with the counter stays off
  // the pop. The mark is dropped whenever the head or N changes.
  logic head_low;
  logic head_in_orbit;
  logic head_ahead;
  logic head_bad;
  logic head_drop;
  logic close_pop;
  logic stale_q;
  logic stale_d;

  assign head_low = (head_hit.crossing < head_open_n);
  assign head_in_orbit = (head_hit.crossing < orbit_i);

  // in (N, counter], so the head waits for a later close
  assign head_ahead = head_in_orbit && not_after(
      head_hit.crossing, head_low, head_counter, head_counter_low
  );

  assign stale_d = head_stays && !open_move_i && !head_double && !match_q && !head_ahead;

  // The mark is cleared in the cycle the last head leaves and in the cycle a
  // hit arrives at an empty layer, so it is zero whenever a new head starts.
  logic stale_clk;

  lul_clock_gate u_clock_gate_stale (
      .clk_i        (layer_clk),
      .enable_i     (head_valid || entry_valid_q || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (stale_clk)
  );

  always_ff @(posedge stale_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else begin
      stale_q <= stale_d;
    end
  end

  // A head whose double-bit error appeared this cycle still counts in the
  // match, because the decode would lengthen the close path. It is left out
  // of the event and counted as an error.
  assign match_o     = match_q;
  assign hit_valid_o = match_q && !head_double;
  assign head_bad    = double_q || (match_q && head_double);
  assign head_drop   = head_valid && !head_bad && (stale_q || (lap_i && match_q));
  assign close_pop   = head_valid && (double_q || match_q || stale_q);

  always_comb begin
    hit_o = '0;
    if (hit_valid_o) begin
      hit_o.straw  = head_hit.straw;
      hit_o.drift  = head_hit.drift;
      hit_o.tot    = head_hit.tot;
      hit_o.ht     = head_hit.ht;
      hit_o.parity = ^{head_hit.straw, head_hit.drift, head_hit.tot, head_hit.ht};
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  // Each check is formed for both positions of the closed pointer (N with a
  // close this cycle, N - 1 without), and close_i only selects the results,
  // so the hit compares run beside the close decision. The newest entry
  // never sits at the pointer itself, because the pointer only passes a
  // crossing by popping it at the head, so its order from N holds in both
  // cases.
  lul_pkg::crossing_t newest_q;
  count_t             live_count;
  logic               live_one;
  logic               live_many;
  logic               newest_low;
  logic               hit_low;
  logic               hit_in_orbit;
  logic               hit_open;
  logic               hit_within;
  logic               hit_behind;
  logic               fits_close;
  logic               fits_hold;
  logic               behind_close;
  logic               behind_hold;
  logic               room_close;
  logic               room_hold;
  logic               late_close;
  logic               late_hold;
  logic               order_close;
  logic               order_hold;
  logic               overflow_close;
  logic               overflow_hold;
  logic               push_close;
  logic               push_hold;

  assign hit_low = (entry_hit_q.crossing < hit_open_n);
  assign hit_in_orbit = (entry_hit_q.crossing < orbit_i);
  assign hit_open = (entry_hit_q.crossing == hit_open_n);
  assign hit_within = hit_in_orbit && not_after(
      entry_hit_q.crossing, hit_low, hit_counter, hit_counter_low
  );
  assign newest_low = (newest_q < hit_open_n);
  assign hit_behind = not_after(entry_hit_q.crossing, hit_low, newest_q, newest_low);

  // entries left after this cycle's pop, none of them being flushed
  assign live_count = count - drain;
  assign live_one = (live_count == count_t'(1));
  assign live_many = (live_count > count_t'(1));

  assign fits_close = hit_within && !hit_open;
  assign fits_hold = hit_within;
  assign behind_close = (close_pop ? live_many : live_one || live_many) && hit_behind;
  assign behind_hold = (live_one || live_many) && hit_behind;
  assign room_close = !full || draining_o || close_pop;
  assign room_hold = !full || draining_o;

  assign late_close = entry_valid_q && !fits_close;
  assign order_close = entry_valid_q && fits_close && behind_close;
  assign overflow_close = entry_valid_q && fits_close && !behind_close && !room_close;
  assign push_close = take && fits_close && !behind_close && room_close;

  assign late_hold = entry_valid_q && !fits_hold;
  assign order_hold = entry_valid_q && fits_hold && behind_hold;
  assign overflow_hold = entry_valid_q && fits_hold && !behind_hold && !room_hold;
  assign push_hold = take && fits_hold && !behind_hold && room_hold;

  assign pop = draining_o || (close_i && close_pop);

  assign late_o = close_i ? late_close : late_hold;
  assign order_o = close_i ? order_close : order_hold;
  assign overflow_o = close_i ? overflow_close : overflow_hold;
  assign push = close_i ? push_close : push_hold;

  // The gate opens on the entry, because the push waits for the close.
  logic newest_clk;

  lul_clock_gate u_clock_gate_newest (
      .clk_i        (layer_clk),
      .enable_i     (entry_valid_q || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (newest_clk)
  );

  always_ff @(posedge newest_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= '0;
    end else if (push) begin
      newest_q <= entry_hit_q.crossing;
    end
  end

  // ==========================================================================
  // Flush
  // ==========================================================================

  // A flush cannot clear the FIFO in place, so the entries held at the end
  // of the flush cycle leave one a cycle from the head, each with a pulse.
  // Hits pushed meanwhile queue behind them.
  assign draining_o = (drain != '0);

  // ==========================================================================
  // Pulses
  // ==========================================================================

  assign discard_o   = close_i && head_drop;
  assign ecc_error_o = close_i && head_valid && head_bad;
  assign flush_o     = draining_o;
  assign corrected_o = (pop && head_single) || head_write_back;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // reset read as data in the disable condition, simulation only
  /* verilator lint_off SYNCASYNCNET */
  a_one_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(draining_o && close_i))
  else $error("lul_ingest_layer: drain and close pop in one cycle");

  a_hit_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({late_o, order_o, overflow_o}))
  else $error("lul_ingest_layer: more than one drop reason for a hit");

  a_head_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {discard_o, flush_o, ecc_error_o}
  ))
  else $error("lul_ingest_layer: more than one drop reason for a head");

  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain <= count)
  else $error("lul_ingest_layer: more entries to flush than held");

  a_head_open_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_double |->
      match_q == (head_valid && (head_hit.crossing == open_i)) && !double_q)
  else $error("lul_ingest_layer: registered head match disagrees with N");

  a_store_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_valid |-> store_empty)
  else $error("lul_ingest_layer: FIFO entries without a head");

  // The head left after a close lies in (P, counter] with the new P.
  a_head_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i && !flush_i |=>
      empty || head_double || (head_in_orbit && not_after(
      head_hit.crossing, head_low, counter_i, counter_low_i
  )))
  else $error("lul_ingest_layer: head outside (P, counter] after a close");

  // A load behind a closed layer or copy gate would be lost without a trace.
  a_copy_gates_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (control_load || head_flags_load) |->
      copy_open)
  else $error("lul_ingest_layer: voted state loads behind a closed copy gate");

  a_layer_gate_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (store_write || head_load || head_write_back || push) |->
      (entry_valid_q || control_q.head_valid))
  else $error("lul_ingest_layer: entry or head loads behind a closed layer gate");

  // entry stage: every presented hit is registered whole, and the next cycle
  // gives it exactly one verdict. A hit presented at the edge that releases
  // reset meets a cleared entry register, so the sampled reset is part of the
  // antecedent.
  /* verilator lint_off SYNCASYNCNET */
  a_entry_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && valid_i |=> entry_valid_q && (entry_hit_q == $past(hit_i)))
  else $error("lul_ingest_layer: presented hit missing from the entry register");
  /* verilator lint_on SYNCASYNCNET */

  a_entry_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_q |-> $onehot({push, late_o, order_o, overflow_o, cleared && !late_o && !order_o &&
                                 !overflow_o}))
  else $error("lul_ingest_layer: hit of the entry register without exactly one verdict");

  a_entry_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !entry_valid_q |-> !push && !late_o && !order_o && !overflow_o && !store_write)
  else $error("lul_ingest_layer: verdict without a hit in the entry register");

  a_isolated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !entry_valid_q |-> (hit_open_n == '0) && (hit_counter == '0))
  else $error("lul_ingest_layer: crossing numbers reach the hit compares of an idle layer");
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
