// ============================================================================
// lul_ingest_layer.sv : elastic FIFO and hit acceptance of one layer
// ============================================================================

module lul_ingest_layer #(
    parameter  int unsigned Depth      = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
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
    output logic                    match_o,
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

  typedef logic [lul_pkg::HitCodeBits-1:0] code_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam count_t FullStore = count_t'(Depth - 1);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // The head entry is held decoded in head_q. Once it has left the FIFO
  // (ahead_q) the FIFO output is the next entry, and its decode runs beside
  // the close decision. A head that arrives alone stays in the FIFO, and
  // head_q is reloaded from it every cycle, which breaks the rule of loads
  // on change only. The coded word then remains the reference while such a
  // head waits, so an upset in it is corrected or reported at the pop and an
  // upset in the copy lasts one cycle. The head leaves the FIFO in the first
  // cycle that brings a hit to the layer, accepted or not, because the FIFO
  // pop must not wait for the judgement of that hit.
  code_t             push_code;
  code_t             store_code;
  lul_pkg::lul_hit_t store_hit;
  logic              store_single;
  logic              store_double;
  logic              store_push;
  logic              store_pop;
  count_t            store_count;
  logic              store_full;
  logic              store_empty;

  lul_pkg::lul_hit_t head_q;
  logic              head_single_q;
  logic              head_double_q;
  logic              ahead_q;
  logic              ahead_d;
  logic              head_load;
  logic              head_bypass;

  logic              empty;
  logic              full;
  logic              one;
  count_t            count;
  logic              push;
  logic              pop;

  lul_secded_enc #(
      .DataWidth(32)
  ) u_enc (
      .data_i(hit_i),
      .code_o(push_code)
  );

  lul_fifo #(
      .T    (code_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (store_push),
      .data_i (push_code),
      .full_o (store_full),
      .pop_i  (store_pop),
      .data_o (store_code),
      .empty_o(store_empty),
      .count_o(store_count)
  );

  lul_secded_dec #(
      .DataWidth(32)
  ) u_dec (
      .code_i  (store_code),
      .data_o  (store_hit),
      .single_o(store_single),
      .double_o(store_double)
  );

  // layer occupancy, the FIFO count plus the head held outside it
  assign empty       = !ahead_q && store_empty;
  assign full        = ahead_q && (store_count == FullStore);
  assign one         = ahead_q ? store_empty : !store_empty;
  assign count       = store_count + count_t'(ahead_q);

  assign store_push  = push;
  assign store_pop   = ahead_q ? pop && !store_empty : pop || (!empty && valid_i);
  assign ahead_d     = ahead_q ? !(pop && store_empty) : !empty && valid_i && !pop;

  // A pushed hit becomes the head when the layer is empty after the pop.
  // Its decode would give the hit itself with no error.
  assign head_bypass = ahead_q ? store_empty : empty || pop;
  assign head_load   = ahead_q ? pop : push || (!empty && !pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= 1'b0;
    end else if (ahead_q != ahead_d) begin
      ahead_q <= ahead_d;
    end
  end

  // ==========================================================================
  // Head crossing against N
  // ==========================================================================

  // The match of the head against N is kept registered for the cycle ahead.
  // Every candidate head is compared with both values N can take, and the
  // pop and the move of N only select, so the match count that decides the
  // close starts from flops.
  logic match_q;
  logic match_d;
  logic head_open_d;
  logic empty_d;
  logic double_d;
  logic hold_stay;
  logic hold_move;
  logic store_stay;
  logic store_move;
  logic bypass_stay;
  logic bypass_move;

  assign hold_stay   = (head_q.crossing == open_i);
  assign hold_move   = (head_q.crossing == open_next_i);
  assign store_stay  = (store_hit.crossing == open_i);
  assign store_move  = (store_hit.crossing == open_next_i);
  assign bypass_stay = (hit_i.crossing == open_i);
  assign bypass_move = (hit_i.crossing == open_next_i);

  always_comb begin
    if (!head_load) begin
      head_open_d = open_move_i ? hold_move : hold_stay;
    end else if (head_bypass) begin
      head_open_d = open_move_i ? bypass_move : bypass_stay;
    end else begin
      head_open_d = open_move_i ? store_move : store_stay;
    end
  end

  assign empty_d  = !push && (pop ? one : empty);
  assign double_d = head_load ? !head_bypass && store_double : head_double_q;
  assign match_d  = !empty_d && !double_d && head_open_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= 1'b0;
    end else if (head_load || open_move_i || pop) begin
      match_q <= match_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      if (head_bypass) begin
        head_q        <= hit_i;
        head_single_q <= 1'b0;
        head_double_q <= 1'b0;
      end else begin
        head_q        <= store_hit;
        head_single_q <= store_single;
        head_double_q <= store_double;
      end
    end
  end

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

  logic head_low;
  logic head_in_orbit;
  logic head_ahead;
  logic head_drop;
  logic close_pop;

  assign head_low = (head_q.crossing < open_i);
  assign head_in_orbit = (head_q.crossing < orbit_i);

  // in (N, counter], so the head waits for a later close
  assign head_ahead = head_in_orbit && !match_q && not_after(
      head_q.crossing, head_low, counter_i, counter_low_i
  );

  assign match_o = match_q;
  assign head_drop = !empty && !head_double_q && !head_ahead && (lap_i || !match_q);
  assign close_pop = !empty && (head_double_q || !head_ahead);

  always_comb begin
    hit_o = '0;
    if (match_o) begin
      hit_o.straw  = head_q.straw;
      hit_o.drift  = head_q.drift;
      hit_o.tot    = head_q.tot;
      hit_o.ht     = head_q.ht;
      hit_o.parity = ^{head_q.straw, head_q.drift, head_q.tot, head_q.ht};
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  // Each check is formed for both positions of the closed pointer (N with a
  // close this cycle, N - 1 without), and close_i only selects the results,
  // so the hit compares run beside the close decision. The newest entry never sits at
  // the pointer itself, because the pointer only passes a crossing by
  // popping it at the head, so its order from N holds in both cases.
  lul_pkg::crossing_t newest_q;
  count_t             drain_q;
  count_t             drain_d;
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

  assign hit_low = (hit_i.crossing < open_i);
  assign hit_in_orbit = (hit_i.crossing < orbit_i);
  assign hit_open = (hit_i.crossing == open_i);
  assign hit_within = hit_in_orbit && not_after(hit_i.crossing, hit_low, counter_i, counter_low_i);
  assign newest_low = (newest_q < open_i);
  assign hit_behind = not_after(hit_i.crossing, hit_low, newest_q, newest_low);

  // entries left after this cycle's pop, none of them being flushed
  assign live_count = count - drain_q;
  assign live_one = (live_count == count_t'(1));
  assign live_many = (live_count > count_t'(1));

  assign fits_close = hit_within && !hit_open;
  assign fits_hold = hit_within;
  assign behind_close = (close_pop ? live_many : live_one || live_many) && hit_behind;
  assign behind_hold = (live_one || live_many) && hit_behind;
  assign room_close = !full || draining_o || close_pop;
  assign room_hold = !full || draining_o;

  assign late_close = valid_i && !fits_close;
  assign order_close = valid_i && fits_close && behind_close;
  assign overflow_close = valid_i && fits_close && !behind_close && !room_close;
  assign push_close = valid_i && fits_close && !behind_close && room_close;

  assign late_hold = valid_i && !fits_hold;
  assign order_hold = valid_i && fits_hold && behind_hold;
  assign overflow_hold = valid_i && fits_hold && !behind_hold && !room_hold;
  assign push_hold = valid_i && fits_hold && !behind_hold && room_hold;

  assign pop = draining_o || (close_i && close_pop);

  assign late_o = close_i ? late_close : late_hold;
  assign order_o = close_i ? order_close : order_hold;
  assign overflow_o = close_i ? overflow_close : overflow_hold;
  assign push = close_i ? push_close : push_hold;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= '0;
    end else if (push) begin
      newest_q <= hit_i.crossing;
    end
  end

  // ==========================================================================
  // Flush
  // ==========================================================================

  // A flush cannot clear the FIFO in place, so the entries held at the end
  // of the flush cycle leave one a cycle from the head, each with a pulse.
  // Hits pushed meanwhile queue behind them.
  count_t count_up;
  count_t count_down;
  count_t count_next;

  assign draining_o = (drain_q != '0);
  assign count_up   = count + 1'b1;
  assign count_down = count - 1'b1;

  always_comb begin
    count_next = count;
    if (push && !pop) count_next = count_up;
    if (pop && !push) count_next = count_down;
  end

  assign drain_d = flush_i ? count_next : drain_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else if (flush_i || draining_o) begin
      drain_q <= drain_d;
    end
  end

  // ==========================================================================
  // Pulses
  // ==========================================================================

  assign discard_o   = close_i && head_drop;
  assign ecc_error_o = close_i && !empty && head_double_q;
  assign flush_o     = draining_o;
  assign corrected_o = pop && head_single_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_q <= count)
  else $error("lul_ingest_layer: more entries to flush than held");

  a_head_open_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      match_q == (!empty && !head_double_q && (head_q.crossing == open_i)))
  else $error("lul_ingest_layer: registered head match disagrees with N");

  a_ahead_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ahead_q ? (count != '0) : (count <= count_t'(1)))
  else $error("lul_ingest_layer: head and FIFO out of step");

  a_store_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !store_full)
  else $error("lul_ingest_layer: FIFO full behind the head");

  // The head left after a close lies in (P, counter] with the new P.
  a_head_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i && !flush_i |=>
      empty || head_double_q || (head_in_orbit && not_after(
      head_q.crossing, head_low, counter_i, counter_low_i
  )))
  else $error("lul_ingest_layer: head outside (P, counter] after a close");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
