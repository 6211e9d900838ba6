// ============================================================================
// lul_track_pair.sv : two tracked words of an ordered queue
// ============================================================================

module lul_track_pair #(
    parameter type         T     = logic [7:0],
    parameter int unsigned Depth = 4,

    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  check_i,
    input  logic                  push_i,
    input  logic                  pop_i,
    input  logic                  track_i,
    input  T                      data_i,
    output logic [CountWidth-1:0] count_o,
    output logic                  inside_a_o,
    output logic                  inside_b_o,
    output logic [CountWidth-1:0] ahead_a_o,
    output logic [CountWidth-1:0] ahead_b_o,
    output logic                  leave_a_o,
    output logic                  leave_b_o,
    output T                      data_a_o,
    output T                      data_b_o
);

  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    Idle   = 2'd0,
    Inside = 2'd1,
    Gone   = 2'd2
  } track_e;

  // ==========================================================================
  // Reference count
  // ==========================================================================

  count_t count_q;
  count_t ahead;

  assign ahead = count_q - count_t'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_q + count_t'(push_i) - count_t'(pop_i);
  end

  // ==========================================================================
  // Tracked words
  // ==========================================================================

  // The first push with track_i high picks word A, a later one word B. Each
  // keeps the number of words ahead of it.
  track_e state_a_q;
  track_e state_b_q;
  T       data_a_q;
  T       data_b_q;
  count_t ahead_a_q;
  count_t ahead_b_q;
  logic   take_a;
  logic   take_b;
  logic   leave_a;
  logic   leave_b;

  assign take_a  = push_i && track_i && state_a_q == Idle;
  assign take_b  = push_i && track_i && state_a_q != Idle && state_b_q == Idle;
  assign leave_a = pop_i && state_a_q == Inside && ahead_a_q == '0;
  assign leave_b = pop_i && state_b_q == Inside && ahead_b_q == '0;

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
      end else if (pop_i && state_a_q == Inside) begin
        ahead_a_q <= ahead_a_q - 1'b1;
      end

      if (take_b) begin
        state_b_q <= Inside;
        data_b_q  <= data_i;
        ahead_b_q <= ahead;
      end else if (leave_b) begin
        state_b_q <= Gone;
      end else if (pop_i && state_b_q == Inside) begin
        ahead_b_q <= ahead_b_q - 1'b1;
      end
    end
  end

  assign count_o    = count_q;
  assign inside_a_o = state_a_q == Inside;
  assign inside_b_o = state_b_q == Inside;
  assign ahead_a_o  = ahead_a_q;
  assign ahead_b_o  = ahead_b_q;
  assign leave_a_o  = leave_a;
  assign leave_b_o  = leave_b;
  assign data_a_o   = data_a_q;
  assign data_b_o   = data_b_q;

  // ==========================================================================
  // Order and occupancy
  // ==========================================================================

  always_comb begin
    if (check_i) begin
      p_depth : assert (count_q <= count_t'(Depth));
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
