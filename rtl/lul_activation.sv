// ============================================================================
// lul_activation.sv : LSTM gates, cell update and head score
// ============================================================================

module lul_activation
  import lul_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the build configuration, this one needs none of it.
    parameter lul_cfg_t Cfg = LulCfgBarrel,
    // verilator lint_on UNUSEDPARAM
    parameter type issue_t  = lul_pkg::lul_issue_t,
    parameter type sums_t   = lul_pkg::lul_sums_t,
    parameter type result_t = lul_pkg::lul_result_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   refresh_i,
    input  issue_t                 sums_next_i,
    input  sums_t                  sums_i,
    input  lul_c_vec_t [Slots-1:0] c_committed_i,
    output result_t                result_o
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
  localparam int unsigned HiddenRoundWidth = ActWidth + 1;  // o * clip(c) stays within +-512
  localparam int unsigned ScoreShift = SigFrac - ScoreWidth;
  localparam int unsigned CellDigits = CellWidth / 2;
  localparam int unsigned GateDigits = SigWidth / 2 + 1;  // a gate as a signed 18-bit word
  localparam int unsigned CellRows = CellDigits + GateDigits + 3;  // f * c, i * g, their signs, constant
  localparam int unsigned HiddenRows = GateDigits + 2;  // o * clip(c), its signs, constant

  // Width of one digit row: the multiplicand doubled, and a sign.
  localparam int unsigned ForgetRowWidth = SigWidth + 2;
  localparam int unsigned InputRowWidth = TanhWidth + 1;
  localparam int unsigned HiddenRowWidth = CellWidth + 1;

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

  // radix-4 digit of a multiplier: -2, -1, 0, 1 or 2
  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } digit_t;

  localparam cell_acc_t CellHalf = cell_acc_t'(1) <<< (CellShift - 1);
  localparam cell_round_t CellMax = cell_round_t'((1 << (CellWidth - 1)) - 1);
  localparam cell_round_t CellMin = -cell_round_t'(1 << (CellWidth - 1));
  localparam cell_round_t CellClip = cell_round_t'(1) <<< CellFrac;
  localparam hidden_acc_t HiddenHalf = hidden_acc_t'(1) <<< (HiddenShift - 1);
  localparam sigmoid_t ScoreHalf = sigmoid_t'(1) << (ScoreShift - 1);
  localparam logic [ScoreWidth:0] ScoreMax = {1'b0, {ScoreWidth{1'b1}}};

  // Each digit row is added with its sign bit inverted and without sign extension, which is
  // exact once -2^(width-1) of every row is added to the constant row.
  function automatic cell_acc_t cell_constant();
    cell_acc_t constant = CellHalf;
    for (int unsigned j = 0; j < CellDigits; j++) begin
      constant -= cell_acc_t'(1) <<< (ForgetRowWidth - 1 + 2 * j + ForgetShift);
    end
    for (int unsigned j = 0; j < GateDigits; j++) begin
      constant -= cell_acc_t'(1) <<< (InputRowWidth - 1 + 2 * j);
    end
    return constant;
  endfunction

  function automatic hidden_acc_t hidden_constant();
    hidden_acc_t constant = HiddenHalf;
    for (int unsigned j = 0; j < GateDigits; j++) begin
      constant -= hidden_acc_t'(1) <<< (HiddenRowWidth - 1 + 2 * j);
    end
    return constant;
  endfunction

  localparam cell_acc_t CellConstant = cell_constant();
  localparam hidden_acc_t HiddenConstant = hidden_constant();

  function automatic digit_t booth_digit(logic [2:0] bits);
    booth_digit.negative = bits[2];
    booth_digit.one      = bits[1] ^ bits[0];
    booth_digit.two      = (bits == 3'b100) || (bits == 3'b011);
  endfunction

  // ==========================================================================
  // Roots
  // ==========================================================================

  // The data root feeds the digit and result gates, which open on the inputs alone. The result
  // valid is voted and sits behind the copy roots, which stay open for the cycle that clears it.
  logic       result_valid_q;
  logic       root_clk;
  logic [2:0] copy_root_clk;

  lul_clock_gate u_root_gate (
      .clk_i        (clk_i),
      .enable_i     (sums_next_i.valid || sums_i.valid || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
  );

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (sums_i.valid || result_valid_q || refresh_i || !rst_ni),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[copy])
    );
  end

  // ==========================================================================
  // Committed c, one stage early
  // ==========================================================================

  // The unit is known in the adder-tree stage, so its c is picked there and held as radix-4
  // digits. A commit never lands between the two stages of a result that is kept.
  cell_t                   cell_previous;
  digit_t [CellDigits-1:0] cell_digits_d;
  digit_t [CellDigits-1:0] cell_digits_q;

  always_comb begin
    cell_previous = c_committed_i[sums_next_i.tag.slot][sums_next_i.tag.unit];
    for (int unsigned j = 0; j < CellDigits; j++) begin
      cell_digits_d[j] = booth_digit({cell_previous, 1'b0}[2*j+:3]);
    end
  end

  logic digits_clk;

  lul_clock_gate u_clock_gate_digits (
      .clk_i        (root_clk),
      .enable_i     (sums_next_i.valid),
      .test_enable_i(1'b0),
      .clk_o        (digits_clk)
  );

  always_ff @(posedge digits_clk) begin
    if (sums_next_i.valid) cell_digits_q <= cell_digits_d;
  end

  // ==========================================================================
  // A stage: gates and cell update
  // ==========================================================================

  sigmoid_t                   input_gate;
  sigmoid_t                   forget_gate;
  tanh_t                      candidate;
  sigmoid_t                   output_gate;
  digit_t    [GateDigits-1:0] input_digits;
  digit_t    [GateDigits-1:0] output_digits_d;
  cell_acc_t                  cell_acc;
  cell_round_t                cell_round;
  cell_t                      cell_d;
  cell_t                      cell_clipped_d;
  sigmoid_t                   score_acc;
  logic      [  ScoreWidth:0] score_round;
  logic      [ScoreWidth-1:0] score_d;

  // The MAC array leaves f, g and o at zero on a head, so the head leaves h and c at zero.
  always_comb begin
    input_gate   = sums_i.gate[0];
    forget_gate  = sums_i.gate[1];
    candidate    = tanh_t'(sums_i.gate[2]);
    output_gate  = sums_i.gate[3];
    input_digits = sums_i.input_digits;
    for (int unsigned j = 0; j < GateDigits; j++) begin
      output_digits_d[j] = booth_digit({1'b0, output_gate, 1'b0}[2*j+:3]);
    end
  end

  // Both products take a row per radix-4 digit, of c and of i. All rows and the rounding
  // constant meet in one carry-save tree ahead of a single prefix adder. Rounding adds half and
  // clears the result LSB when the dropped bits come out zero, which gives half to even without
  // a second carry chain.
  logic      [CellRows-1:0][CellAccWidth-1:0] cell_rows;
  cell_acc_t                                  forget_negate;
  cell_acc_t                                  input_negate;
  logic      [ ForgetRowWidth-1:0]            forget_row;
  logic      [  InputRowWidth-1:0]            input_row;

  always_comb begin
    forget_negate = '0;
    for (int unsigned j = 0; j < CellDigits; j++) begin
      forget_row = ((ForgetRowWidth'(forget_gate) & {ForgetRowWidth{cell_digits_q[j].one}})
                 | ((ForgetRowWidth'(forget_gate) << 1) & {ForgetRowWidth{cell_digits_q[j].two}}))
                 ^ {ForgetRowWidth{cell_digits_q[j].negative}};
      forget_row[ForgetRowWidth-1] = !forget_row[ForgetRowWidth-1];
      cell_rows[j] = cell_acc_t'(forget_row) << (2 * j + ForgetShift);
      forget_negate[2*j+ForgetShift] = cell_digits_q[j].negative;
    end

    input_negate = '0;
    for (int unsigned j = 0; j < GateDigits; j++) begin
      input_row = ((InputRowWidth'(candidate) & {InputRowWidth{input_digits[j].one}})
                | ((InputRowWidth'(candidate) << 1) & {InputRowWidth{input_digits[j].two}}))
                ^ {InputRowWidth{input_digits[j].negative}};
      input_row[InputRowWidth-1] = !input_row[InputRowWidth-1];
      cell_rows[CellDigits+j] = cell_acc_t'(input_row) << (2 * j);
      input_negate[2*j] = input_digits[j].negative;
    end

    cell_rows[CellRows-3] = forget_negate;
    cell_rows[CellRows-2] = input_negate;
    cell_rows[CellRows-1] = CellConstant;
  end

  lul_row_sum #(
      .Width(CellAccWidth),
      .Rows (CellRows)
  ) u_cell_sum (
      .rows_i(cell_rows),
      .sum_o (cell_acc)
  );

  always_comb begin
    cell_round = cell_round_t'(cell_acc >>> CellShift);
    if (cell_acc[CellShift-1:0] == '0) cell_round[0] = 1'b0;

    if (cell_round > CellMax) cell_d = cell_t'(CellMax);
    else if (cell_round < CellMin) cell_d = cell_t'(CellMin);
    else cell_d = cell_t'(cell_round);

    // Clipping the rounded value directly gives the same as clipping the saturated c.
    if (cell_round > CellClip) cell_clipped_d = cell_t'(CellClip);
    else if (cell_round < -CellClip) cell_clipped_d = cell_t'(-CellClip);
    else cell_clipped_d = cell_t'(cell_round);
  end

  // head score
  always_comb begin
    score_acc   = input_gate + ScoreHalf;
    score_round = score_acc[SigWidth-1:ScoreShift];
    if (score_acc[ScoreShift-1:0] == '0) score_round[0] = 1'b0;

    score_d = '0;
    if (sums_i.tag.head)
      score_d = (score_round > ScoreMax) ? ScoreMax[ScoreWidth-1:0] : score_round[ScoreWidth-1:0];
  end

  // ==========================================================================
  // V registers
  // ==========================================================================

  lul_tag_t                                 result_tag_q;
  logic                                     result_param_error_q;
  digit_t                  [GateDigits-1:0] output_digits_q;
  cell_t                                    cell_q;
  cell_t                                    cell_clipped_q;
  logic                    [ScoreWidth-1:0] score_q;

  // The result valid opens the fault manager's buffer gates, so it is voted like the MAC valids.
  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0),
      .CopyClocks(1'b1)
  ) u_result_valid (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (sums_i.valid || result_valid_q),
      .refresh_i (refresh_i),
      .d_i       (sums_i.valid),
      .q_o       (result_valid_q)
  );

  logic result_clk;

  lul_clock_gate u_clock_gate_result (
      .clk_i        (root_clk),
      .enable_i     (sums_i.valid),
      .test_enable_i(1'b0),
      .clk_o        (result_clk)
  );

  always_ff @(posedge result_clk) begin
    if (sums_i.valid) begin
      result_tag_q         <= sums_i.tag;
      result_param_error_q <= sums_i.param_error;
      output_digits_q      <= output_digits_d;
      cell_q               <= cell_d;
      cell_clipped_q       <= cell_clipped_d;
      score_q              <= score_d;
    end
  end

  // ==========================================================================
  // V stage: hidden output
  // ==========================================================================

  logic          [HiddenRows-1:0][HiddenAccWidth-1:0] hidden_rows;
  hidden_acc_t                                        hidden_negate;
  logic          [HiddenRowWidth-1:0]                 hidden_row;
  hidden_acc_t                                        hidden_acc;
  hidden_round_t                                      hidden_round;
  hidden_t                                            hidden;

  // a row per radix-4 digit of o
  always_comb begin
    hidden_negate = '0;
    for (int unsigned j = 0; j < GateDigits; j++) begin
      hidden_row = ((HiddenRowWidth'(cell_clipped_q) & {HiddenRowWidth{output_digits_q[j].one}})
                 | ((HiddenRowWidth'(cell_clipped_q) << 1)
                    & {HiddenRowWidth{output_digits_q[j].two}}))
                 ^ {HiddenRowWidth{output_digits_q[j].negative}};
      hidden_row[HiddenRowWidth-1] = !hidden_row[HiddenRowWidth-1];
      hidden_rows[j] = hidden_acc_t'(hidden_row) << (2 * j);
      hidden_negate[2*j] = output_digits_q[j].negative;
    end
    hidden_rows[HiddenRows-2] = hidden_negate;
    hidden_rows[HiddenRows-1] = HiddenConstant;
  end

  lul_row_sum #(
      .Width(HiddenAccWidth),
      .Rows (HiddenRows)
  ) u_hidden_sum (
      .rows_i(hidden_rows),
      .sum_o (hidden_acc)
  );

  // |o x clip(c)| is at most 2^26, so the rounded value needs one bit above h and only +512
  // saturates.
  always_comb begin
    hidden_round = hidden_round_t'(hidden_acc >>> HiddenShift);
    if (hidden_acc[HiddenShift-1:0] == '0) hidden_round[0] = 1'b0;

    if (hidden_round[ActWidth] != hidden_round[ActWidth-1]) begin
      hidden = {hidden_round[ActWidth], {(ActWidth - 1) {!hidden_round[ActWidth]}}};
    end else begin
      hidden = hidden_round[ActWidth-1:0];
    end
  end

  always_comb begin
    result_o.valid       = result_valid_q;
    result_o.tag         = result_tag_q;
    result_o.param_error = result_param_error_q;
    result_o.h           = hidden;
    result_o.c           = cell_q;
    result_o.score       = score_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is harmless in
  // simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  sums_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_i.valid |-> !$isunknown(sums_i));

  state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sums_next_i.valid |-> !$isunknown(c_committed_i[sums_next_i.tag.slot]));

  // The digits register loads on every edge that sees an announcement, so its tag is tracked in
  // flops of the same clock, cleared by the reset because the gated clock stops in reset. An upset
  // of the gate latch can add one edge in the cycle of an announcement. That edge loads the same
  // digits twice, and a single repeat of the announcement before its sums is therefore allowed.
  logic     digits_loaded_q;
  logic     digits_repeated_q;
  lul_tag_t digits_tag_q;
  logic     repeated_announcement;

  assign repeated_announcement = digits_loaded_q && sums_next_i.valid && !sums_i.valid
                                 && sums_next_i.tag == digits_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      digits_loaded_q   <= 1'b0;
      digits_repeated_q <= 1'b0;
      digits_tag_q      <= '0;
    end else begin
      digits_loaded_q   <= sums_next_i.valid;
      digits_repeated_q <= repeated_announcement;
      if (sums_next_i.valid) digits_tag_q <= sums_next_i.tag;
    end
  end

  next_announces_sums :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    digits_loaded_q && !repeated_announcement |-> sums_i.valid && sums_i.tag == digits_tag_q);

  announcement_repeated_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repeated_announcement |-> !digits_repeated_q);

  sums_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sums_i.valid |-> digits_loaded_q && sums_i.tag == digits_tag_q);

  head_leaves_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_o.valid && result_o.tag.head |-> result_o.h == '0 && result_o.c == '0);

  score_only_on_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_o.valid && !result_o.tag.head |-> result_o.score == '0);

  result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_o.valid |-> !$isunknown(result_o));
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
