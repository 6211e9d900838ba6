// ============================================================================
// lul_activation.sv : LSTM gates, cell update and head score
// ============================================================================

module lul_activation
  import lul_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the build configuration, this one needs none of it.
    parameter lul_cfg_t Cfg = LulCfgBarrel
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  lul_sums_t               sums_i,
    input  lul_c_vec_t  [Slots-1:0] c_committed_i,
    input  logic        [      7:0] threshold_i,
    output lul_result_t             result_o,
    output logic                    busy_o
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int unsigned CellAccWidth = SigWidth + 1 + TanhWidth;  // i * g, signed
  localparam int unsigned CellShift = SigFrac + TanhFrac - CellFrac;
  localparam int unsigned ForgetShift = TanhFrac - CellFrac;  // f * c moved to 30 fraction bits
  localparam int unsigned CellRoundWidth = CellAccWidth - CellShift;
  localparam int unsigned HiddenAccWidth = SigWidth + 1 + CellWidth;
  localparam int unsigned HiddenShift = SigFrac + CellFrac - ActFrac;
  localparam int unsigned HiddenRoundWidth = HiddenAccWidth - HiddenShift;
  localparam int unsigned ScoreShift = SigFrac - ScoreWidth;

  typedef logic [SigWidth-1:0] sigmoid_t;
  typedef logic signed [SigWidth:0] sigmoid_signed_t;
  typedef logic signed [TanhWidth-1:0] tanh_t;
  typedef logic signed [CellWidth-1:0] cell_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [CellAccWidth-1:0] cell_acc_t;
  typedef logic signed [CellRoundWidth-1:0] cell_round_t;
  typedef logic signed [HiddenAccWidth-1:0] hidden_acc_t;
  typedef logic signed [HiddenRoundWidth-1:0] hidden_round_t;
  typedef logic signed [ActWidth-1:0] hidden_t;

  localparam sum_t SigmoidOne = sum_t'(1) <<< SigFrac;
  localparam sum_t SigmoidHalf = sum_t'(1) <<< (SigFrac - 1);
  localparam sum_t TanhOne = sum_t'(1) <<< TanhFrac;
  localparam cell_acc_t CellHalf = cell_acc_t'(1) <<< (CellShift - 1);
  localparam cell_round_t CellMax = cell_round_t'((1 << (CellWidth - 1)) - 1);
  localparam cell_round_t CellMin = -cell_round_t'(1 << (CellWidth - 1));
  localparam cell_t CellClip = cell_t'(1) <<< CellFrac;
  localparam hidden_acc_t HiddenHalf = hidden_acc_t'(1) <<< (HiddenShift - 1);
  localparam hidden_round_t HiddenMax = hidden_round_t'((1 << (ActWidth - 1)) - 1);
  localparam hidden_round_t HiddenMin = -hidden_round_t'(1 << (ActWidth - 1));
  localparam sigmoid_t ScoreHalf = sigmoid_t'(1) << (ScoreShift - 1);
  localparam logic [ScoreWidth:0] ScoreMax = {1'b0, {ScoreWidth{1'b1}}};

  function automatic sigmoid_t hard_sigmoid(sum_t z);
    sum_t shifted = z + SigmoidHalf;
    if (shifted < 0) return '0;
    if (shifted > SigmoidOne) return sigmoid_t'(SigmoidOne);
    return sigmoid_t'(shifted);
  endfunction

  function automatic tanh_t hard_tanh(sum_t z);
    if (z < -TanhOne) return tanh_t'(-TanhOne);
    if (z > TanhOne) return tanh_t'(TanhOne);
    return tanh_t'(z);
  endfunction

  // ==========================================================================
  // A stage: gates and cell update
  // ==========================================================================

  logic            [     Gates-1:0][SumWidth-1:0] gate_sum;
  sigmoid_t                                       input_gate;
  sigmoid_signed_t                                forget_gate;
  tanh_t                                          candidate;
  sigmoid_t                                       output_gate;
  cell_t                                          cell_previous;
  cell_acc_t                                      cell_acc;
  cell_round_t                                    cell_round;
  cell_t                                          cell_d;
  sigmoid_t                                       score_acc;
  logic            [  ScoreWidth:0]               score_round;
  logic            [ScoreWidth-1:0]               score_d;
  logic                                           decision_d;

  // A head result must leave h and c at zero, so f, g and o are forced to zero ahead of the products.
  always_comb begin
    gate_sum      = sums_i.sum;
    input_gate    = hard_sigmoid(gate_sum[0]);
    forget_gate   = sums_i.tag.head ? '0 : sigmoid_signed_t'(hard_sigmoid(gate_sum[1]));
    candidate     = sums_i.tag.head ? '0 : hard_tanh(gate_sum[2]);
    output_gate   = sums_i.tag.head ? '0 : hard_sigmoid(gate_sum[3]);
    cell_previous = c_committed_i[sums_i.tag.slot][sums_i.tag.unit];
  end

  // Rounding adds half and clears the result LSB when the dropped bits come out zero, which
  // gives half to even without a second carry chain.
  always_comb begin
    cell_acc = ((forget_gate * cell_previous) <<< ForgetShift)
             + (sigmoid_signed_t'(input_gate) * candidate) + CellHalf;
    cell_round = cell_round_t'(cell_acc >>> CellShift);
    if (cell_acc[CellShift-1:0] == '0) cell_round[0] = 1'b0;

    if (cell_round > CellMax) cell_d = cell_t'(CellMax);
    else if (cell_round < CellMin) cell_d = cell_t'(CellMin);
    else cell_d = cell_t'(cell_round);
  end

  // head score
  always_comb begin
    score_acc   = input_gate + ScoreHalf;
    score_round = score_acc[SigWidth-1:ScoreShift];
    if (score_acc[ScoreShift-1:0] == '0) score_round[0] = 1'b0;

    score_d = '0;
    if (sums_i.tag.head)
      score_d = (score_round > ScoreMax) ? ScoreMax[ScoreWidth-1:0] : score_round[ScoreWidth-1:0];
    decision_d = sums_i.tag.head && (score_d >= threshold_i);
  end

  // ==========================================================================
  // V registers
  // ==========================================================================

  logic                      result_valid_q;
  lul_tag_t                  result_tag_q;
  logic                      result_param_error_q;
  sigmoid_t                  output_gate_q;
  cell_t                     cell_q;
  logic     [ScoreWidth-1:0] score_q;
  logic                      decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) result_valid_q <= 1'b0;
    else if (sums_i.valid || result_valid_q) result_valid_q <= sums_i.valid;
  end

  always_ff @(posedge clk_i) begin
    if (sums_i.valid) begin
      result_tag_q         <= sums_i.tag;
      result_param_error_q <= sums_i.param_error;
      output_gate_q        <= output_gate;
      cell_q               <= cell_d;
      score_q              <= score_d;
      decision_q           <= decision_d;
    end
  end

  assign busy_o = result_valid_q;

  // ==========================================================================
  // V stage: hidden output
  // ==========================================================================

  cell_t         cell_clipped;
  hidden_acc_t   hidden_acc;
  hidden_round_t hidden_round;
  hidden_t       hidden;

  always_comb begin
    if (cell_q > CellClip) cell_clipped = CellClip;
    else if (cell_q < -CellClip) cell_clipped = -CellClip;
    else cell_clipped = cell_q;

    hidden_acc   = (sigmoid_signed_t'(output_gate_q) * cell_clipped) + HiddenHalf;
    hidden_round = hidden_round_t'(hidden_acc >>> HiddenShift);
    if (hidden_acc[HiddenShift-1:0] == '0) hidden_round[0] = 1'b0;

    if (hidden_round > HiddenMax) hidden = hidden_t'(HiddenMax);
    else if (hidden_round < HiddenMin) hidden = hidden_t'(HiddenMin);
    else hidden = hidden_t'(hidden_round);
  end

  always_comb begin
    result_o.valid       = result_valid_q;
    result_o.tag         = result_tag_q;
    result_o.param_error = result_param_error_q;
    result_o.h           = hidden;
    result_o.c           = cell_q;
    result_o.score       = score_q;
    result_o.decision    = decision_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is harmless in
  // simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  sums_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_i.valid |-> !$isunknown(sums_i));

  state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_i.valid |-> !$isunknown(
      {cell_previous, threshold_i}
  ));

  head_leaves_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_o.valid && result_o.tag.head |-> result_o.h == '0 && result_o.c == '0);

  score_only_on_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_o.valid && !result_o.tag.head |-> result_o.score == '0 && !result_o.decision);

  result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_o.valid |-> !$isunknown(result_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
