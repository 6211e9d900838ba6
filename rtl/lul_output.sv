// ============================================================================
// lul_output.sv : decision-word formatting and output queue
// ============================================================================

module lul_output
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg = LulCfgBarrel
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  lul_retire_t   retire_i,
    output logic          retire_ready_o,
    input  logic          loss_i,
    input  logic          config_error_i,
    output logic          decision_valid_o,
    input  logic          decision_ready_i,
    output lul_decision_t decision_o,
    output logic          sent_o
);

  localparam int unsigned Depth = Cfg.output_depth;
  localparam int unsigned WordWidth = $bits(lul_decision_t);
  localparam int unsigned PadWidth = DataBits - WordWidth;

  typedef logic [CodeBits-1:0] code_t;

  logic                         push;
  logic                         pop;
  logic                         full;
  logic                         empty;
  logic                         loss_q;
  lul_decision_t                word;
  code_t                        push_code;
  code_t                        head_code;
  logic          [DataBits-1:0] head_data;
  logic                         head_single;
  logic                         head_double;
  lul_decision_t                head_word;

  assign push = retire_i.valid && retire_ready_o;
  assign pop  = decision_valid_o && decision_ready_i;

  // ==========================================================================
  // Sticky loss flag
  // ==========================================================================

  // A loss pulse in the cycle a word is taken belongs to the next word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_q <= 1'b0;
    end else if (push || loss_i) begin
      loss_q <= loss_i;
    end
  end

  // ==========================================================================
  // Word format
  // ==========================================================================

  always_comb begin
    word                     = '0;
    word.bank                = retire_i.bank;
    word.flags.config_error  = config_error_i;
    word.flags.loss          = loss_q;
    word.flags.input_error   = retire_i.input_error;
    word.flags.param_error   = retire_i.param_error;
    word.flags.uncorrectable = retire_i.uncorrectable;
    word.flags.corrected     = retire_i.corrected;
    word.decision            = retire_i.decision;
    word.score               = retire_i.score;
    word.hit_count           = retire_i.hit_count;
    word.road                = retire_i.road;
    word.crossing            = retire_i.crossing;
    word.parity              = ^word;
  end

  lul_secded_enc #(
      .DataWidth(DataBits)
  ) u_encoder (
      .data_i({{PadWidth{1'b0}}, word}),
      .code_o(push_code)
  );

  // ==========================================================================
  // Queue
  // ==========================================================================

  lul_fifo #(
      .T    (code_t),
      .Depth(Depth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_code),
      .full_o (full),
      .pop_i  (pop),
      .data_o (head_code),
      .empty_o(empty),
      // The fill level is not needed beyond full and empty.
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign retire_ready_o   = !full;
  assign decision_valid_o = !empty;
  assign sent_o           = pop;

  // ==========================================================================
  // Head decode
  // ==========================================================================

  lul_secded_dec #(
      .DataWidth(DataBits)
  ) u_decoder (
      .code_i  (head_code),
      .data_o  (head_data),
      .single_o(head_single),
      .double_o(head_double)
  );

  // A queue error is reported in the word's own flags, and the parity is
  // formed again so the port keeps even parity. Padding that decodes to a
  // non-zero value means more errors than the code can see.
  always_comb begin
    head_word = lul_decision_t'(head_data[WordWidth-1:0]);
    head_word.flags.corrected = head_word.flags.corrected || head_single;
    head_word.flags.uncorrectable = head_word.flags.uncorrectable || head_double
        || (head_data[DataBits-1:WordWidth] != '0);
    head_word.parity = 1'b0;
    head_word.parity = ^head_word;
  end

  assign decision_o = head_word;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  a_decision_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decision_valid_o && !decision_ready_i |=> decision_valid_o && $stable(
      decision_o
  ))
  else $error("lul_output: decision word changed while waiting");

  a_retire_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_i.valid && !retire_ready_o |=> retire_i.valid && $stable(
      retire_i
  ))
  else $error("lul_output: retire request dropped while waiting");

  a_word_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_valid_o |-> !(^decision_o))
  else $error("lul_output: decision word parity is odd");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
