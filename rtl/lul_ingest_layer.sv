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
    input  lul_pkg::crossing_t      wrap_i,
    input  lul_pkg::crossing_t      span_i,
    input  logic                    lapped_i,
    input  logic                    close_i,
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

  // Distance from the oldest open crossing N, modulo the orbit. wrap_i is
  // L - N, so both results come from one adder each and a select.
  function automatic lul_pkg::crossing_t distance(lul_pkg::crossing_t from,
                                                  lul_pkg::crossing_t wrap, lul_pkg::crossing_t to);
    return (to < from) ? to + wrap : to - from;
  endfunction

  code_t              push_code;
  code_t              head_code;
  lul_pkg::lul_hit_t  head;
  logic               head_single;
  logic               head_double;
  logic               full;
  logic               empty;
  count_t             count;
  count_t             live_count;
  logic               push;
  logic               pop;
  count_t             drain_q;
  count_t             drain_d;
  lul_pkg::crossing_t newest_q;

  // ==========================================================================
  // Elastic FIFO
  // ==========================================================================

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
      .push_i (push),
      .data_i (push_code),
      .full_o (full),
      .pop_i  (pop),
      .data_o (head_code),
      .empty_o(empty),
      .count_o(count)
  );

  lul_secded_dec #(
      .DataWidth(32)
  ) u_dec (
      .code_i  (head_code),
      .data_o  (head),
      .single_o(head_single),
      .double_o(head_double)
  );

  // ==========================================================================
  // Head at a close
  // ==========================================================================

  lul_pkg::crossing_t head_distance;
  logic               head_in_orbit;
  logic               head_ahead;
  logic               head_drop;
  logic               close_pop;

  assign draining_o    = (drain_q != '0);
  assign head_distance = distance(open_i, wrap_i, head.crossing);
  assign head_in_orbit = (head.crossing < orbit_i);

  // in (N, counter], so the head waits for a later close
  assign head_ahead    = head_in_orbit && (head_distance != '0) && (head_distance <= span_i);

  assign match_o       = !empty && !head_double && (head.crossing == open_i);
  assign head_drop     = !empty && !head_double && (head.crossing != open_i) && !head_ahead;
  assign close_pop     = !empty && (head_double || !head_ahead);

  always_comb begin
    hit_o = '0;
    if (match_o) begin
      hit_o.straw  = head.straw;
      hit_o.drift  = head.drift;
      hit_o.tot    = head.tot;
      hit_o.ht     = head.ht;
      hit_o.parity = ^{head.straw, head.drift, head.tot, head.ht};
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  // Each check is formed for both positions of the closed pointer (N with a
  // close this cycle, N - 1 without), and close_i only selects at the end.
  // Without a close the pointer is N - 1, so a span of L - 1 means the
  // counter has come round to the pointer and the window is empty. The
  // newest entry never sits at the pointer itself, because the pointer only
  // passes a crossing by popping it at the head, so its distance from N
  // orders it in both cases.
  lul_pkg::crossing_t hit_distance;
  lul_pkg::crossing_t newest_distance;
  logic               hit_in_orbit;
  logic               fits_close;
  logic               fits_hold;
  logic               fits;
  logic               kept;
  logic               behind;

  assign hit_distance    = distance(open_i, wrap_i, hit_i.crossing);
  assign newest_distance = distance(open_i, wrap_i, newest_q);
  assign hit_in_orbit    = (hit_i.crossing < orbit_i);
  assign live_count      = count - drain_q;

  assign fits_close      = hit_in_orbit && (hit_distance != '0) && (hit_distance <= span_i);
  assign fits_hold       = hit_in_orbit && (hit_distance <= span_i) && !lapped_i;
  assign fits            = close_i ? fits_close : fits_hold;

  // entries left after this cycle's pop, none of them being flushed
  assign kept            = close_i ? (live_count > count_t'(close_pop)) : (live_count != '0);
  assign behind          = kept && (hit_distance <= newest_distance);

  assign pop             = draining_o || (close_i && close_pop);

  assign late_o          = valid_i && !fits;
  assign order_o         = valid_i && fits && behind;
  assign overflow_o      = valid_i && fits && !behind && full && !pop;
  assign push            = valid_i && fits && !behind && !(full && !pop);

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
  assign drain_d = flush_i ? count + count_t'(push) - count_t'(pop) : drain_q - 1'b1;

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
  assign ecc_error_o = close_i && !empty && head_double;
  assign flush_o     = draining_o;
  assign corrected_o = pop && head_single;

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

  // The head left after a close lies in (P, counter] with the new P.
  a_head_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i && !flush_i |=>
      empty || head_double || (head_in_orbit && (head_distance <= span_i) && !lapped_i))
  else $error("lul_ingest_layer: head outside (P, counter] after a close");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
