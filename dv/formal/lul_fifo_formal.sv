// ============================================================================
// lul_fifo_formal.sv : FIFO harness with two tracked words
// ============================================================================

module lul_fifo_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [7:0] data_i,
    input logic       pop_i,
    input logic       track_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [CountWidth-1:0] count_t;

  logic       full;
  logic       empty;
  logic [7:0] data;
  count_t     count;

  lul_fifo #(
      .T    (logic [7:0]),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data),
      .empty_o(empty),
      .count_o(count)
  );

  // ==========================================================================
  // Reference handshake
  // ==========================================================================

  logic   started_q = 1'b0;
  logic   check;
  logic   push;
  logic   pop;
  count_t count_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  assign check = started_q && rst_ni;
  assign pop   = pop_i && (count_q != '0);
  assign push  = push_i && (count_q != count_t'(Depth) || pop);

  // ==========================================================================
  // Tracked words
  // ==========================================================================

  logic       leave_a;
  logic       leave_b;
  logic [7:0] data_a;
  logic [7:0] data_b;

  lul_track_pair #(
      .T    (logic [7:0]),
      .Depth(Depth)
  ) u_track (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .check_i   (check),
      .push_i    (push),
      .pop_i     (pop),
      .track_i   (track_i),
      .data_i    (data_i),
      .count_o   (count_q),
      .inside_a_o(),
      .inside_b_o(),
      .ahead_a_o (),
      .ahead_b_o (),
      .leave_a_o (leave_a),
      .leave_b_o (leave_b),
      .data_a_o  (data_a),
      .data_b_o  (data_b)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (check) begin
      p_count : assert (count == count_q);
      p_full : assert (full == (count_q == count_t'(Depth)));
      p_empty : assert (empty == (count_q == '0));
      p_data_a : assert (!leave_a || data == data_a);
      p_data_b : assert (!leave_b || data == data_b);
    end
  end

endmodule
