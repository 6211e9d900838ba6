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

  // tracked word: not seen, inside, gone
  typedef enum logic [1:0] {
    Idle   = 2'd0,
    Inside = 2'd1,
    Gone   = 2'd2
  } track_e;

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
  // Reference handshake and count
  // ==========================================================================

  logic   started_q = 1'b0;
  logic   push;
  logic   pop;
  count_t count_q;
  count_t ahead;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  assign pop   = pop_i && (count_q != '0);
  assign push  = push_i && (count_q != count_t'(Depth) || pop);
  assign ahead = count_q - count_t'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_q + count_t'(push) - count_t'(pop);
  end

  // ==========================================================================
  // Tracked words
  // ==========================================================================

  // The first push with track_i high picks word A, a later one word B. Each
  // keeps the number of words ahead of it.
  track_e     state_a_q;
  track_e     state_b_q;
  logic [7:0] data_a_q;
  logic [7:0] data_b_q;
  count_t     ahead_a_q;
  count_t     ahead_b_q;
  logic       take_a;
  logic       take_b;
  logic       leave_a;
  logic       leave_b;

  assign take_a  = push && track_i && state_a_q == Idle;
  assign take_b  = push && track_i && state_a_q != Idle && state_b_q == Idle;
  assign leave_a = pop && state_a_q == Inside && ahead_a_q == '0;
  assign leave_b = pop && state_b_q == Inside && ahead_b_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_a_q <= Idle;
      state_b_q <= Idle;
      data_a_q  <= '0;
      data_b_q  <= '0;
      ahead_a_q <= '0;
      ahead_b_q <= '0;
    end else begin
      if (take_a) begin
        state_a_q <= Inside;
        data_a_q  <= data_i;
        ahead_a_q <= ahead;
      end else if (leave_a) begin
        state_a_q <= Gone;
      end else if (pop && state_a_q == Inside) begin
        ahead_a_q <= ahead_a_q - 1'b1;
      end

      if (take_b) begin
        state_b_q <= Inside;
        data_b_q  <= data_i;
        ahead_b_q <= ahead;
      end else if (leave_b) begin
        state_b_q <= Gone;
      end else if (pop && state_b_q == Inside) begin
        ahead_b_q <= ahead_b_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      p_count : assert (count == count_q);
      p_depth : assert (count_q <= count_t'(Depth));
      p_full : assert (full == (count_q == count_t'(Depth)));
      p_empty : assert (empty == (count_q == '0));
      p_data_a : assert (!leave_a || data == data_a_q);
      p_data_b : assert (!leave_b || data == data_b_q);
      p_held_a : assert (state_a_q != Inside || ahead_a_q < count_q);
      p_held_b : assert (state_b_q != Inside || ahead_b_q < count_q);
      p_state : assert (state_a_q != 2'd3 && state_b_q != 2'd3);
      p_pair : assert (state_b_q == Idle || state_a_q != Idle);
      p_order : assert (state_b_q != Gone || state_a_q == Gone);
      p_order_inside : assert (state_a_q != Inside || state_b_q != Inside ||
                               ahead_a_q < ahead_b_q);
    end
  end

endmodule
