// ============================================================================
// lul_mac_array.sv : 48-lane multiply-accumulate array of one copy
// ============================================================================

module lul_mac_array
  import lul_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the build configuration, this one needs none of it.
    parameter lul_cfg_t Cfg = LulCfgBarrel,
    // verilator lint_on UNUSEDPARAM
    parameter type issue_t     = lul_pkg::lul_issue_t,
    parameter type fetch_req_t = lul_pkg::lul_fetch_req_t,
    parameter type fetch_rsp_t = lul_pkg::lul_fetch_rsp_t,
    parameter type sums_t      = lul_pkg::lul_sums_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   refresh_i,
    input  issue_t                 issue_i,
    input  lul_x_vec_t             x_i,
    input  lul_h_vec_t [Slots-1:0] h_committed_i,
    input  lul_h_vec_t [Slots-1:0] h_latest_i,
    output fetch_req_t             fetch_o,
    // verilator lint_off UNUSEDSIGNAL
    // The corrected flag is reported by the parameter store itself.
    input  fetch_rsp_t             fetch_i,
    // verilator lint_on UNUSEDSIGNAL
    output issue_t                 sums_next_o,
    output sums_t                  sums_o
);

  // ==========================================================================
  // Row layout and widths
  // ==========================================================================

  localparam int unsigned Rotations = 4;
  localparam int unsigned BiasByte = Lanes;  // gate biases follow the 48 weights
  localparam int unsigned HeadBiasByte = Units;  // head bias follows the 8 head weights
  localparam int unsigned BiasShift = ActFrac;
  localparam int unsigned TanhGate = 2;

  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [ActWidth-1:0] activation_t;
  typedef logic [ProductWidth-1:0] row_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef logic [SigWidth-1:0] gate_t;

  // The Booth rows of a lane enter the trees zero-extended with their sign bits inverted, which
  // adds 2^(9+2j) for digit j. The bias row takes the sum of these back over all inputs, so only
  // the bias sign reaches the upper columns.
  localparam int unsigned Digits = ActWidth / 2;
  localparam int unsigned LaneRows = Digits + 1;

  function automatic sum_t tree_correction();
    sum_t correction = '0;
    for (int unsigned j = 0; j < Digits; j++) begin
      correction -= sum_t'(Inputs) <<< (WeightWidth + 1 + 2 * j);
    end
    return correction;
  endfunction

  localparam sum_t TreeCorrection = tree_correction();

  localparam sum_t SigmoidEdge = sum_t'(1) <<< (SigFrac - 1);  // z of 2, hardsigmoid at 1
  localparam sum_t TanhEdge = sum_t'(1) <<< TanhFrac;
  localparam gate_t SigmoidOne = gate_t'(1) << SigFrac;
  localparam int unsigned InputDigits = SigWidth / 2 + 1;

  // product held by a lane, constant arguments only
  function automatic int unsigned lane_product(int unsigned lane, int unsigned rotation);
    int unsigned index = lane + rotation;
    return (index >= Lanes) ? index - Lanes : index;
  endfunction

  function automatic int unsigned next_input(int unsigned k);
    return (k + 1 == Inputs) ? 0 : k + 1;
  endfunction

  function automatic weight_t row_byte(int unsigned index);
    return fetch_i.data[WeightWidth*index+:WeightWidth];
  endfunction

  // Between the clip points z + 1/2 differs from z in bits 15 and 16 only.
  function automatic gate_t hard_sigmoid(sum_t z);
    if (z < -SigmoidEdge) return '0;
    if (z > SigmoidEdge) return SigmoidOne;
    return {z[SigWidth-1:SigFrac-1] + 2'd1, z[SigFrac-2:0]};
  endfunction

  function automatic gate_t hard_tanh(sum_t z);
    if (z < -TanhEdge) return gate_t'(-TanhEdge);
    if (z > TanhEdge) return gate_t'(TanhEdge);
    return z[SigWidth-1:0];
  endfunction

  // radix-4 digit {negative, one, two} of three multiplier bits
  function automatic logic [2:0] booth_digit(logic [2:0] bits);
    return {bits[2], bits[1] ^ bits[0], (bits == 3'b100) || (bits == 3'b011)};
  endfunction

  // ==========================================================================
  // F stage: fetch, weight mapping and rotation
  // ==========================================================================

  assign fetch_o.valid = issue_i.valid;
  assign fetch_o.bank  = issue_i.tag.bank;
  assign fetch_o.row   = issue_i.tag.head ? RowWidth'(HeadRow) : RowWidth'(issue_i.tag.unit);

  weight_t                 product_weight  [ Lanes];
  weight_t                 gate_bias       [ Gates];
  logic        [Slots-1:0] slot_onehot;
  logic                    from_latest;
  lul_h_vec_t              h_selected;
  activation_t             input_activation[Inputs];
  weight_t                 lane_weight_d   [ Lanes];
  weight_t                 group_bias_d    [ Gates];
  logic        [Gates-1:0] lane_shift_d;

  // weights and biases in product order
  always_comb begin
    for (int unsigned p = 0; p < Lanes; p++) begin
      product_weight[p] = issue_i.tag.head ? '0 : row_byte(p);
    end
    for (int unsigned g = 0; g < Gates; g++) begin
      gate_bias[g] = issue_i.tag.head ? '0 : row_byte(BiasByte + g);
    end

    // Head weights sit on gate 0 of the h inputs, so the head score comes out of the gate-0 sum.
    if (issue_i.tag.head) begin
      for (int unsigned j = 0; j < Units; j++) begin
        product_weight[Gates*(InputsX+j)] = row_byte(j);
      end
      gate_bias[0] = row_byte(HeadBiasByte);
    end
  end

  // h source as an AND-OR, selects decoded from the tag
  always_comb begin
    from_latest = (issue_i.tag.h_src == HSrcLatest);
    for (int unsigned s = 0; s < Slots; s++) begin
      slot_onehot[s] = (issue_i.tag.slot == 1'(s));
    end

    h_selected = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      h_selected |= h_latest_i[s] & {$bits(lul_h_vec_t) {from_latest && slot_onehot[s]}};
      h_selected |= h_committed_i[s] & {$bits(lul_h_vec_t) {!from_latest && slot_onehot[s]}};
    end

    for (int unsigned k = 0; k < InputsX; k++) begin
      input_activation[k] = x_i[k];
    end
    for (int unsigned j = 0; j < Units; j++) begin
      input_activation[InputsX+j] = h_selected[j];
    end
  end

  // rotate weights onto lanes
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      lane_weight_d[l] = product_weight[l];
      for (int unsigned r = 1; r < Rotations; r++) begin
        if (issue_i.tag.rotation == 2'(r)) lane_weight_d[l] = product_weight[lane_product(l, r)];
      end
    end

    // Adder tree m sums lanes 4k+m, which hold gate (m + r) mod 4, so its bias follows the rotation.
    for (int unsigned m = 0; m < Gates; m++) begin
      group_bias_d[m] = gate_bias[m];
      for (int unsigned r = 1; r < Rotations; r++) begin
        if (issue_i.tag.rotation == 2'(r)) group_bias_d[m] = gate_bias[(m+r)&(Gates-1)];
      end
    end

    // Lane 4k+m takes input k + 1 once m + r passes the last gate.
    for (int unsigned m = 0; m < Gates; m++) begin
      lane_shift_d[m] = (32'(m) + 32'(issue_i.tag.rotation)) >= Gates;
    end
  end

  // ==========================================================================
  // Stage valids and roots
  // ==========================================================================

  // The valids and the late h7 load open clock gates, so they are voted. One upset copy changes
  // no gate and no result, and is written over at the next load or refresh.
  typedef struct packed {
    logic late_hidden;
    logic out_valid;
    logic sum_valid;
    logic mul_valid;
  } stage_valid_t;

  stage_valid_t stage_valid_d;
  stage_valid_t stage_valid_q;
  logic         mul_valid_q;
  logic         sum_valid_q;
  logic         out_valid_q;
  logic         late_hidden_q;
  logic         in_flight;
  logic         root_clk;
  logic [2:0]   copy_root_clk;

  assign mul_valid_q   = stage_valid_q.mul_valid;
  assign sum_valid_q   = stage_valid_q.sum_valid;
  assign out_valid_q   = stage_valid_q.out_valid;
  assign late_hidden_q = stage_valid_q.late_hidden;
  assign in_flight     = issue_i.valid || mul_valid_q || sum_valid_q || out_valid_q;

  // Unit 7 of the newest h reaches the result buffer in the cycle in which the next step issues,
  // so the step's first multiply cycle reads it from there and the lane register takes it then.
  // This keeps the forwarding multiplexers out of the activation stage.
  always_comb begin
    stage_valid_d.mul_valid   = issue_i.valid;
    stage_valid_d.sum_valid   = mul_valid_q;
    stage_valid_d.out_valid   = sum_valid_q;
    stage_valid_d.late_hidden = issue_i.valid && issue_i.tag.step_first
                                && (issue_i.tag.h_src == HSrcLatest);
  end

  // The data root feeds the stage gates, which all open on an issue or a valid.
  lul_clock_gate u_root_gate (
      .clk_i        (clk_i),
      .enable_i     (issue_i.valid || mul_valid_q || sum_valid_q || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
  );

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (in_flight || refresh_i || !rst_ni),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[copy])
    );
  end

  lul_tmr_reg #(
      .T         (stage_valid_t),
      .ResetValue(stage_valid_t'('0)),
      .CopyClocks(1'b1)
  ) u_stage_valid (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (in_flight),
      .refresh_i (refresh_i),
      .d_i       (stage_valid_d),
      .q_o       (stage_valid_q)
  );

  // ==========================================================================
  // I stage: Booth rows and lane-group trees
  // ==========================================================================

  lul_tag_t                      mul_tag_q;
  logic                          mul_param_error_q;
  weight_t                       lane_weight_q     [ Lanes];
  activation_t                   input_activation_q[Inputs];
  weight_t                       mul_bias_q        [ Gates];
  logic        [  Digits-1:0][2:0] lane_digits       [ Lanes];
  row_t        [LaneRows-1:0]    lane_rows         [ Lanes];
  sum_t        [         1:0]    csa_pair_d        [ Gates];

  (* keep *) logic [Inputs-1:0][Gates-1:0] lane_shift_q;

  logic multiply_clk;

  lul_clock_gate u_clock_gate_multiply (
      .clk_i        (root_clk),
      .enable_i     (issue_i.valid),
      .test_enable_i(1'b0),
      .clk_o        (multiply_clk)
  );

  always_ff @(posedge multiply_clk) begin
    if (issue_i.valid) begin
      mul_tag_q         <= issue_i.tag;
      mul_param_error_q <= fetch_i.error;
      lane_weight_q     <= lane_weight_d;
      mul_bias_q        <= group_bias_d;
    end
  end

  activation_t late_hidden_value;

  assign late_hidden_value = h_latest_i[mul_tag_q.slot][Units-1];

  // Lane registers load in the first cycle of every pass. The end-cap build thus gives pass 1
  // its own copy of x and h, read again from the record and the committed h, so an upset of a
  // lane register reaches one pass only and shows up in the compare. The rotation is held for a
  // pass too, and its lane shifts load here, one set per input, because a single set fanned out
  // to all 120 selects of the rotation put the multiply stage past the clock. The sets are equal,
  // so they carry a keep attribute, which stops synthesis from merging them back into one.
  logic lanes_load;
  logic lanes_clk;

  assign lanes_load = issue_i.valid && issue_i.tag.step_first;

  lul_clock_gate u_clock_gate_lanes (
      .clk_i        (root_clk),
      .enable_i     (lanes_load || late_hidden_q),
      .test_enable_i(1'b0),
      .clk_o        (lanes_clk)
  );

  always_ff @(posedge lanes_clk) begin
    if (lanes_load) begin
      input_activation_q <= input_activation;
      lane_shift_q       <= {Inputs{lane_shift_d}};
    end else if (late_hidden_q) begin
      input_activation_q[Inputs-1] <= late_hidden_value;
    end
  end

  // The inputs are recoded from their registers, and the late h7 from the result buffer beside
  // them, so the late select acts on digits and no recoding follows it.
  logic [Digits-1:0][2:0] activation_digits[Inputs];
  logic [Digits-1:0][2:0] late_digits;
  logic [Digits-1:0][2:0] multiply_digits[Inputs];

  for (genvar k = 0; k < Inputs; k++) begin : g_input_digits
    lul_booth_digits #(
        .Width(ActWidth)
    ) u_digits (
        .value_i (input_activation_q[k]),
        .digits_o(activation_digits[k])
    );
  end

  lul_booth_digits #(
      .Width(ActWidth)
  ) u_late_digits (
      .value_i (late_hidden_value),
      .digits_o(late_digits)
  );

  always_comb begin
    multiply_digits = activation_digits;
    if (late_hidden_q) multiply_digits[Inputs-1] = late_digits;
  end

  // rotate digits onto lanes
  always_comb begin
    for (int unsigned k = 0; k < Inputs; k++) begin
      for (int unsigned m = 0; m < Gates; m++) begin
        lane_digits[Gates*k+m] = lane_shift_q[k][m] ? multiply_digits[next_input(k)] :
            multiply_digits[k];
      end
    end
  end

  // The activation is the recoded operand of each lane, so only the weights switch its rows.
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    lul_booth_rows #(
        .WeightWidth    (WeightWidth),
        .ActivationWidth(ActWidth)
    ) u_rows (
        .weight_i(lane_weight_q[l]),
        .digits_i(lane_digits[l]),
        .rows_o  (lane_rows[l])
    );
  end

  // The rows of a lane group are reduced to carry-save form ahead of the register, which then
  // holds two words per tree in place of twelve products.
  for (genvar m = 0; m < Gates; m++) begin : g_group
    logic [Inputs*LaneRows-1:0][SumWidth-1:0] group_rows;

    always_comb begin
      for (int unsigned k = 0; k < Inputs; k++) begin
        for (int unsigned j = 0; j < LaneRows; j++) begin
          group_rows[LaneRows*k+j] = SumWidth'(lane_rows[Gates*k+m][j]);
        end
      end
    end

    lul_row_csa #(
        .Width(SumWidth),
        .Rows (Inputs * LaneRows)
    ) u_csa (
        .rows_i(group_rows),
        .pair_o(csa_pair_d[m])
    );
  end

  // ==========================================================================
  // M stage: final adders and un-rotation
  // ==========================================================================

  lul_tag_t                           sum_tag_q;
  logic                               sum_param_error_q;
  sum_t     [1:0]                     csa_pair_q        [Gates];
  weight_t                            sum_bias_q        [Gates];
  logic     [Gates-1:0][SumWidth-1:0] group_sum;
  logic     [Gates-1:0][SumWidth-1:0] gate_sum_d;
  gate_t    [Gates-1:0]               gate_d;
  logic     [InputDigits-1:0][2:0]    input_digits_d;
  logic     [SigWidth+1:0]            input_word;  // i as a signed word, a zero below

  logic sum_clk;

  lul_clock_gate u_clock_gate_sum (
      .clk_i        (root_clk),
      .enable_i     (mul_valid_q),
      .test_enable_i(1'b0),
      .clk_o        (sum_clk)
  );

  always_ff @(posedge sum_clk) begin
    if (mul_valid_q) begin
      sum_tag_q         <= mul_tag_q;
      sum_param_error_q <= mul_param_error_q;
      csa_pair_q        <= csa_pair_d;
      sum_bias_q        <= mul_bias_q;
    end
  end

  // Each tree sums a fixed lane group and the gate order is restored after it, so a rotated
  // pass moves every gate onto another tree and a stuck tree shows up as a mismatch.
  for (genvar m = 0; m < Gates; m++) begin : g_tree
    logic [2:0][SumWidth-1:0] tree_rows;

    always_comb begin
      tree_rows[0] = csa_pair_q[m][0];
      tree_rows[1] = csa_pair_q[m][1];
      tree_rows[2] = (sum_t'(sum_bias_q[m]) <<< BiasShift) + TreeCorrection;
    end

    lul_row_sum #(
        .Width(SumWidth),
        .Rows (3)
    ) u_sum (
        .rows_i(tree_rows),
        .sum_o (group_sum[m])
    );
  end

  // gate g comes from tree (g - r) mod 4
  always_comb begin
    for (int unsigned g = 0; g < Gates; g++) begin
      gate_sum_d[g] = group_sum[g];
      for (int unsigned r = 1; r < Rotations; r++) begin
        if (sum_tag_q.rotation == 2'(r)) gate_sum_d[g] = group_sum[(g+Gates-r)&(Gates-1)];
      end
    end
  end

  // The gates are clipped here, where there is time, and i is recoded into multiplier digits,
  // so the cell update starts its products from registers. A head keeps gate 0 alone.
  always_comb begin
    for (int unsigned g = 0; g < Gates; g++) begin
      gate_d[g] = (g == TanhGate) ? hard_tanh(gate_sum_d[g]) : hard_sigmoid(gate_sum_d[g]);
      if (sum_tag_q.head && g != 0) gate_d[g] = '0;
    end
    input_word = {1'b0, gate_d[0], 1'b0};
    for (int unsigned j = 0; j < InputDigits; j++) begin
      input_digits_d[j] = booth_digit(input_word[2*j+:3]);
    end
  end

  // The activation picks the committed c of this bundle a cycle ahead of its sums.
  assign sums_next_o = '{valid: sum_valid_q, tag: sum_tag_q};

  // ==========================================================================
  // Sum registers
  // ==========================================================================

  lul_tag_t out_tag_q;
  logic out_param_error_q;
  gate_t [Gates-1:0] gate_q;
  logic [InputDigits-1:0][2:0] input_digits_q;

  logic out_clk;

  lul_clock_gate u_clock_gate_out (
      .clk_i        (root_clk),
      .enable_i     (sum_valid_q),
      .test_enable_i(1'b0),
      .clk_o        (out_clk)
  );

  always_ff @(posedge out_clk) begin
    if (sum_valid_q) begin
      out_tag_q         <= sum_tag_q;
      out_param_error_q <= sum_param_error_q;
      gate_q            <= gate_d;
      input_digits_q    <= input_digits_d;
    end
  end

  always_comb begin
    sums_o.valid        = out_valid_q;
    sums_o.tag          = out_tag_q;
    sums_o.param_error  = out_param_error_q;
    sums_o.gate         = gate_q;
    sums_o.input_digits = input_digits_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  logic activation_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) activation_loaded_q <= 1'b0;
    else if (issue_i.valid && issue_i.tag.step_first) activation_loaded_q <= 1'b1;
  end

  // pass whose first issue loaded the lane registers
  logic [1:0] lanes_pass_q;

  always_ff @(posedge clk_i) begin
    if (lanes_load) lanes_pass_q <= issue_i.tag.pass;
  end

  // The disable condition reads the asynchronous reset as data, which is harmless in
  // simulation-only code.
  /* verilator lint_off SYNCASYNCNET */

  pass_loads_own_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i.valid && !issue_i.tag.step_first |-> issue_i.tag.pass == lanes_pass_q);

  // Every stage gate sits behind the data root, so the root must be open when one of them is.
  stage_gates_under_root :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lanes_load || late_hidden_q || mul_valid_q || sum_valid_q |-> u_root_gate.enable_i);

  issue_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i.valid |-> !$isunknown(
      issue_i.tag
  ));

  head_is_step_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i.valid && issue_i.tag.head |-> issue_i.tag.step_first && issue_i.tag.unit == '0);

  activation_loaded_before_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i.valid |-> issue_i.tag.step_first || activation_loaded_q);

  rotation_held_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i.valid && !issue_i.tag.step_first && mul_valid_q
      |-> issue_i.tag.rotation == mul_tag_q.rotation);

  sums_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_o.valid |-> !$isunknown(sums_o));
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
