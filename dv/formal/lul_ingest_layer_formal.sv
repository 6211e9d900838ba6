// ============================================================================
// lul_ingest_layer_formal.sv : elastic FIFO harness with two tracked hits
// ============================================================================

module lul_ingest_layer_formal (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               refresh_i,
    input logic               valid_i,
    input lul_pkg::lul_hit_t  hit_i,
    input lul_pkg::crossing_t orbit_i,
    input lul_pkg::crossing_t open_i,
    input lul_pkg::crossing_t open_next_i,
    input logic               open_move_i,
    input lul_pkg::crossing_t counter_i,
    input logic               counter_low_i,
    input logic               close_i,
    input logic               lap_i,
    input logic               flush_i,
    input logic               track_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [CountWidth-1:0] count_t;

  logic                    entry_valid;
  logic                    head_valid;
  logic                    match;
  logic                    hit_valid;
  lul_pkg::lul_event_hit_t hit;
  logic                    draining;
  logic                    late;
  logic                    order;
  logic                    overflow;
  logic                    discard;
  logic                    flush;
  logic                    ecc_error;
  logic                    corrected;

  lul_ingest_layer #(
      .Depth(Depth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .root_clk_i     (clk_i),
      .copy_root_clk_i({3{clk_i}}),
      .refresh_i      (refresh_i),
      .valid_i      (valid_i),
      .hit_i        (hit_i),
      .orbit_i      (orbit_i),
      .open_i       (open_i),
      .open_next_i  (open_next_i),
      .open_move_i  (open_move_i),
      .counter_i    (counter_i),
      .counter_low_i(counter_low_i),
      .close_i      (close_i),
      .lap_i        (lap_i),
      .flush_i      (flush_i),
      .clear_i      (1'b0),
      .entry_valid_o(entry_valid),
      .head_valid_o (head_valid),
      .match_o      (match),
      .hit_valid_o  (hit_valid),
      .hit_o        (hit),
      .draining_o   (draining),
      .late_o       (late),
      .order_o      (order),
      .overflow_o   (overflow),
      .discard_o    (discard),
      .flush_o      (flush),
      .ecc_error_o  (ecc_error),
      .corrected_o  (corrected)
  );

  // ==========================================================================
  // Handshake seen at the ports
  // ==========================================================================

  // A hit is judged in the cycle after it is presented, and taken unless one
  // of the three drop pulses names it then. A head leaves with a flush pulse
  // or at a close with a hit, discard or error. The inputs from the aligner
  // are free, and so belong to the cycle of the judgement.
  logic              started_q = 1'b0;
  logic              check;
  logic              presented_q;
  lul_pkg::lul_hit_t presented_hit_q;
  logic              push;
  logic              pop;
  count_t            count_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q <= 1'b0;
    end else begin
      presented_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) presented_hit_q <= hit_i;
  end

  assign check = started_q && rst_ni;
  assign push  = presented_q && !late && !order && !overflow;
  assign pop   = draining || (close_i && (hit_valid || discard || ecc_error));

  // ==========================================================================
  // Tracked hits
  // ==========================================================================

  logic              inside_a;
  logic              inside_b;
  count_t            ahead_a;
  count_t            ahead_b;
  logic              leave_a;
  logic              leave_b;
  lul_pkg::lul_hit_t data_a;
  lul_pkg::lul_hit_t data_b;

  lul_track_pair #(
      .T    (lul_pkg::lul_hit_t),
      .Depth(Depth)
  ) u_track (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .check_i   (check),
      .push_i    (push),
      .pop_i     (pop),
      .track_i   (track_i),
      .data_i    (presented_hit_q),
      .count_o   (count_q),
      .inside_a_o(inside_a),
      .inside_b_o(inside_b),
      .ahead_a_o (ahead_a),
      .ahead_b_o (ahead_b),
      .leave_a_o (leave_a),
      .leave_b_o (leave_b),
      .data_a_o  (data_a),
      .data_b_o  (data_b)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The head is read through its decoder, and a leaving hit that matched
  // must also appear whole on hit_o.
  logic                    expect_a;
  logic                    expect_b;
  lul_pkg::lul_event_hit_t sent;

  assign expect_a = leave_a && hit_valid;
  assign expect_b = leave_b && hit_valid;

  always_comb begin
    sent        = '0;
    sent.straw  = expect_a ? data_a.straw : data_b.straw;
    sent.drift  = expect_a ? data_a.drift : data_b.drift;
    sent.tot    = expect_a ? data_a.tot : data_b.tot;
    sent.ht     = expect_a ? data_a.ht : data_b.ht;
    sent.parity = ^{sent.straw, sent.drift, sent.tot, sent.ht};
  end

  // Where each tracked hit sits, as its code word: in the head register
  // with nothing ahead of it, else in the store behind the read pointer.
  // These also carry the induction.
  typedef logic [lul_pkg::HitCodeBits-1:0] code_t;
  typedef logic [$clog2(Depth)-1:0] ptr_t;

  code_t code_a;
  code_t code_b;
  ptr_t  slot_a;
  ptr_t  slot_b;

  lul_secded_enc #(
      .DataWidth(32)
  ) u_enc_a (
      .data_i(data_a),
      .code_o(code_a)
  );

  lul_secded_enc #(
      .DataWidth(32)
  ) u_enc_b (
      .data_i(data_b),
      .code_o(code_b)
  );

  assign slot_a = u_dut.control_q.read_ptr + ptr_t'(ahead_a) - 1'b1;
  assign slot_b = u_dut.control_q.read_ptr + ptr_t'(ahead_b) - 1'b1;

  always_comb begin
    if (check) begin
      p_entry : assert (entry_valid == presented_q &&
                        (!presented_q || u_dut.entry_hit_q == presented_hit_q));
      p_judged : assert (presented_q || (!late && !order && !overflow && !u_dut.push));
      p_pop : assert (pop == u_dut.pop);
      p_push : assert (push == u_dut.push);
      p_count : assert (u_dut.count == count_q);
      p_drain : assert (u_dut.drain <= count_q);
      p_store : assert (u_dut.head_valid || u_dut.store_empty);
      p_flags : assert (head_valid || (!u_dut.match_q && !u_dut.double_q && !u_dut.stale_q));
      p_data_a : assert (!leave_a || u_dut.head_hit == data_a);
      p_data_b : assert (!leave_b || u_dut.head_hit == data_b);
      p_sent : assert (!(expect_a || expect_b) || hit == sent);
      p_code_a : assert (!inside_a ||
                         (ahead_a == '0 ? u_dut.head_code_q : u_dut.storage_q[slot_a]) == code_a);
      p_code_b : assert (!inside_b ||
                         (ahead_b == '0 ? u_dut.head_code_q : u_dut.storage_q[slot_b]) == code_b);
    end
  end

endmodule
