// ============================================================================
// tb_datapath.sv : unit testbench of the MAC array and activation
// ============================================================================

module tb_datapath;
  import lul_pkg::*;

  // ==========================================================================
  // Stimulus modes and records
  // ==========================================================================

  localparam int ModeRandom = 0;  // random rows, inputs and state
  localparam int ModeTargeted = 1;  // rows built for chosen gate sums
  localparam int ModeExtreme = 2;  // full-scale weights and activations
  localparam int ModeSaturation = 3;  // largest time over threshold, saturated gates
  localparam int Modes = 4;

  localparam int Rotations = 3;
  localparam int Drain = 16;
  localparam int MaxReports = 20;
  localparam int HiddenBits = ActWidth + CellWidth + ScoreWidth;

  // one cycle of stimulus
  typedef struct packed {
    logic                   valid;
    lul_tag_t               tag;
    logic                   fetch_error;
    logic                   write_row;
    logic [RowDataBits-1:0] row_data;
    logic                   drive_inputs;  // x and the selected h vector
    lul_x_vec_t             x;
    lul_h_vec_t             h;
    logic                   hold_state;    // c held for a rotation group
    int                     group;
    int                     index;
    int                     upset_lane;    // lane register flipped in this issue's multiply cycle
    int                     upset_bit;
  } plan_t;

  // an expected output and the cycle it is due in
  // The gate sums z stay with the expected gates, for the cell update that follows.
  typedef struct packed {
    int                             due;
    int                             group;
    int                             index;
    logic [Gates-1:0][SumWidth-1:0] z;
    lul_sums_t                      sums;
  } sums_expect_t;

  typedef struct packed {
    int          due;
    int          group;
    int          index;
    lul_result_t result;
  } result_expect_t;

  // ==========================================================================
  // Clock, reset and bookkeeping
  // ==========================================================================

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned reports = 0;

  always #5 clk = ~clk;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (reports < MaxReports) $error("%s", what);
      reports++;
    end
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

  lul_issue_t                      issue;
  lul_x_vec_t                      x_vec;
  lul_h_vec_t     [     Slots-1:0] h_committed;
  lul_h_vec_t     [     Slots-1:0] h_latest;
  lul_c_vec_t     [     Slots-1:0] c_committed;
  lul_fetch_req_t                  fetch_req;
  lul_fetch_rsp_t                  fetch_rsp;
  lul_issue_t                      sums_next;
  lul_sums_t                       sums;
  lul_result_t                     result;
  logic                            refresh;

  lul_mac_array u_mac_array (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .refresh_i    (refresh),
      .issue_i      (issue),
      .x_i          (x_vec),
      .h_committed_i(h_committed),
      .h_latest_i   (h_latest),
      .fetch_o      (fetch_req),
      .fetch_i      (fetch_rsp),
      .sums_next_o  (sums_next),
      .sums_o       (sums)
  );

  lul_activation u_activation (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .refresh_i    (refresh),
      .sums_next_i  (sums_next),
      .sums_i       (sums),
      .c_committed_i(c_committed),
      .result_o     (result)
  );

  // ==========================================================================
  // Booth digits and rows of a lane against the product, all operand pairs
  // ==========================================================================

  localparam int BoothRows = ActWidth / 2 + 1;

  logic signed [ WeightWidth-1:0]                       sweep_weight;
  logic signed [    ActWidth-1:0]                       sweep_activation;
  logic        [BoothRows-1:0][WeightWidth+ActWidth-1:0] sweep_rows;
  int unsigned                                          sweep_pairs = 0;

  logic        [BoothRows-2:0][2:0]                      sweep_digits;

  lul_booth_digits #(
      .Width(ActWidth)
  ) u_booth_digits (
      .value_i (sweep_activation),
      .digits_o(sweep_digits)
  );

  lul_booth_rows #(
      .WeightWidth    (WeightWidth),
      .ActivationWidth(ActWidth)
  ) u_booth_rows (
      .weight_i(sweep_weight),
      .digits_i(sweep_digits),
      .rows_o  (sweep_rows)
  );

  // The rows carry 2^(9+2j) for every digit j on top of the product.
  initial begin
    logic [WeightWidth+ActWidth-1:0] total;
    for (int w = 0; w < (1 << WeightWidth); w++) begin
      for (int a = 0; a < (1 << ActWidth); a++) begin
        sweep_weight     = WeightWidth'(w);
        sweep_activation = ActWidth'(a);
        #1;
        total = '0;
        for (int j = 0; j < BoothRows; j++) total += sweep_rows[j];
        for (int j = 0; j < BoothRows - 1; j++) total -= 18'(1) << (WeightWidth + 1 + 2 * j);
        check(total == 18'(sweep_weight * sweep_activation), $sformatf(
              "Booth rows of %0d x %0d give %0d", sweep_weight, sweep_activation,
              $signed(total)));
        sweep_pairs++;
      end
    end
  end

  // ==========================================================================
  // Parameter rows and fetch responder
  // ==========================================================================

  logic [RowDataBits-1:0] param_row       [2][ParamRows];
  logic                   fetch_error;
  logic                   fetch_corrected;

  always_comb begin
    fetch_rsp.data      = 'x;
    fetch_rsp.corrected = fetch_corrected;
    fetch_rsp.error     = fetch_error;
    if (fetch_req.valid && fetch_req.row < RowWidth'(ParamRows)) begin
      fetch_rsp.data = param_row[fetch_req.bank][fetch_req.row];
    end
  end

  // ==========================================================================
  // Fixed-point reference
  // ==========================================================================

  int unsigned cover_sigmoid_edge_low = 0;
  int unsigned cover_sigmoid_edge_high = 0;
  int unsigned cover_sigmoid_below = 0;
  int unsigned cover_sigmoid_above = 0;
  int unsigned cover_tanh_edge_low = 0;
  int unsigned cover_tanh_edge_high = 0;
  int unsigned cover_tanh_below = 0;
  int unsigned cover_tanh_above = 0;
  int unsigned cover_cell_tie_even = 0;
  int unsigned cover_cell_tie_odd = 0;
  int unsigned cover_cell_saturate_high = 0;
  int unsigned cover_cell_saturate_low = 0;
  int unsigned cover_hidden_tie_even = 0;
  int unsigned cover_hidden_tie_odd = 0;
  int unsigned cover_hidden_clip_high = 0;
  int unsigned cover_hidden_low = 0;
  int unsigned cover_score_tie_even = 0;
  int unsigned cover_score_tie_odd = 0;
  int unsigned cover_score_clamp = 0;
  int unsigned cover_param_error = 0;
  int unsigned cover_head = 0;
  int unsigned cover_rotation[Rotations];
  int unsigned cover_rotation_compare = 0;
  int unsigned cover_gate_closed = 0;
  int unsigned cover_issue_after_close = 0;

  function automatic longint row_byte(input logic [RowDataBits-1:0] row, input int index);
    logic signed [7:0] value;
    value = row[8*index+:8];
    return longint'(value);
  endfunction

  function automatic longint floor_pow2(input longint value, input int shift);
    longint divisor = longint'(1) << shift;
    longint quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient = quotient - 1;
    return quotient;
  endfunction

  // round half to even, tie reports an exact half and its quotient parity
  function automatic longint round_even(input longint value, input int shift, output int tie);
    longint quotient = floor_pow2(value, shift);
    longint remainder = value - quotient * (longint'(1) << shift);
    longint half = longint'(1) << (shift - 1);
    tie = 0;
    if (remainder == half) tie = (quotient % 2 != 0) ? 2 : 1;
    if (remainder > half || (remainder == half && quotient % 2 != 0)) quotient = quotient + 1;
    return quotient;
  endfunction

  function automatic longint clip(input longint value, input longint low, input longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint hard_sigmoid(input longint z);
    if (z == -32768) cover_sigmoid_edge_low++;
    if (z == 32768) cover_sigmoid_edge_high++;
    if (z < -32768) cover_sigmoid_below++;
    if (z > 32768) cover_sigmoid_above++;
    return clip(z + 32768, 0, 65536);
  endfunction

  function automatic longint hard_tanh(input longint z);
    if (z == -16384) cover_tanh_edge_low++;
    if (z == 16384) cover_tanh_edge_high++;
    if (z < -16384) cover_tanh_below++;
    if (z > 16384) cover_tanh_above++;
    return clip(z, -16384, 16384);
  endfunction

  function automatic longint head_score(input longint z);
    int     tie;
    longint rounded = round_even(clip(z + 32768, 0, 65536), 8, tie);
    if (tie == 1) cover_score_tie_even++;
    if (tie == 2) cover_score_tie_odd++;
    if (rounded == 256) cover_score_clamp++;
    return (rounded > 255) ? 255 : rounded;
  endfunction

  // value of radix-4 digits {negative, one, two}, with the LSB digit first
  function automatic longint digit_value(input logic [SigWidth/2:0][2:0] digits);
    longint value = 0;
    longint digit;
    for (int j = SigWidth / 2; j >= 0; j--) begin
      if (digits[j][1] && digits[j][0]) return -1;
      digit = digits[j][1] ? 1 : (digits[j][0] ? 2 : 0);
      value = 4 * value + (digits[j][2] ? -digit : digit);
    end
    return value;
  endfunction

  // gate sums from the row in product order, unrotated
  longint activation_model[Inputs];

  function automatic sums_expect_t expect_sums(input plan_t entry,
                                               input logic [RowDataBits-1:0] row, input int due);
    sums_expect_t                           expected;
    logic         [Gates-1:0][SumWidth-1:0] gate_sum;
    logic         [Gates-1:0][SigWidth-1:0] gate;
    longint                                 z;

    for (int g = 0; g < Gates; g++) begin
      if (entry.tag.head) begin
        z = 0;
        if (g == 0) begin
          z = row_byte(row, Units) * 512;
          for (int u = 0; u < Units; u++) z += row_byte(row, u) * activation_model[InputsX+u];
        end
      end else begin
        z = row_byte(row, Lanes + g) * 512;
        for (int k = 0; k < Inputs; k++) z += row_byte(row, 4 * k + g) * activation_model[k];
      end
      gate_sum[g] = SumWidth'(z);
      gate[g] = (g == 2) ? SigWidth'(clip(z, -16384, 16384)) : SigWidth'(clip(z + 32768, 0, 65536));
      if (entry.tag.head && g != 0) gate[g] = '0;
    end

    expected.due              = due;
    expected.group            = entry.group;
    expected.index            = entry.index;
    expected.sums.valid       = 1'b1;
    expected.sums.tag         = entry.tag;
    expected.sums.param_error = entry.fetch_error;
    expected.z                = gate_sum;
    expected.sums.gate        = gate;
    expected.sums.input_digits = 'x;
    return expected;
  endfunction

  function automatic result_expect_t expect_result(input sums_expect_t sums_in,
                                                   input longint c_previous);
    result_expect_t                           expected;
    logic           [Gates-1:0][SumWidth-1:0] gate_sum;
    longint                                   z        [Gates];
    longint i, f, g, o, cell_state, cell_rounded, hidden, score;
    int tie;

    gate_sum = sums_in.z;
    for (int n = 0; n < Gates; n++) z[n] = longint'($signed(gate_sum[n]));

    expected.due                = sums_in.due + 1;
    expected.group              = sums_in.group;
    expected.index              = sums_in.index;
    expected.result             = '0;
    expected.result.valid       = 1'b1;
    expected.result.tag         = sums_in.sums.tag;
    expected.result.param_error = sums_in.sums.param_error;

    if (sums_in.sums.tag.head) begin
      cover_head++;
      score = head_score(z[0]);
      expected.result.score = ScoreWidth'(score);
    end else begin
      i = hard_sigmoid(z[0]);
      f = hard_sigmoid(z[1]);
      g = hard_tanh(z[2]);
      o = hard_sigmoid(z[3]);

      cell_rounded = round_even(f * c_previous * 16 + i * g, 20, tie);
      if (tie == 1) cover_cell_tie_even++;
      if (tie == 2) cover_cell_tie_odd++;
      if (cell_rounded > 2047) cover_cell_saturate_high++;
      if (cell_rounded < -2048) cover_cell_saturate_low++;
      cell_state = clip(cell_rounded, -2048, 2047);

      hidden = round_even(o * clip(cell_state, -1024, 1024), 17, tie);
      if (tie == 1) cover_hidden_tie_even++;
      if (tie == 2) cover_hidden_tie_odd++;
      if (hidden > 511) cover_hidden_clip_high++;
      if (hidden == -512) cover_hidden_low++;

      expected.result.h = ActWidth'(clip(hidden, -512, 511));
      expected.result.c = CellWidth'(cell_state);
    end
    return expected;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  plan_t plan_queue[$];
  int    next_group = 0;

  function automatic logic [ActWidth-1:0] random_activation();
    return ActWidth'($urandom());
  endfunction

  // x from a hit record as the sequencer forms it
  function automatic lul_x_vec_t record_x(input int unsigned tot);
    lul_x_vec_t x;
    x[0] = ActWidth'($urandom_range(0, 31) * 16);
    x[1] = ActWidth'(tot * 8);
    x[2] = ActWidth'($urandom_range(0, 1) * 256);
    x[3] = ActWidth'($urandom_range(0, 31) * 16);
    return x;
  endfunction

  function automatic lul_h_vec_t random_h();
    lul_h_vec_t h;
    for (int u = 0; u < Units; u++) h[u] = random_activation();
    return h;
  endfunction

  function automatic logic [RowDataBits-1:0] random_row();
    logic [RowDataBits-1:0] row;
    for (int w = 0; w < RowDataBits / 32; w++) row[32*w+:32] = $urandom();
    return row;
  endfunction

  function automatic logic [7:0] extreme_byte();
    int choice = $urandom_range(0, 4);
    case (choice)
      0: return 8'h80;
      1: return 8'h7f;
      2: return 8'h81;
      3: return 8'h00;
      default: return 8'($urandom());
    endcase
  endfunction

  function automatic logic [ActWidth-1:0] extreme_activation();
    int choice = $urandom_range(0, 4);
    case (choice)
      0: return ActWidth'(-512);
      1: return ActWidth'(511);
      2: return ActWidth'(-511);
      3: return '0;
      default: return random_activation();
    endcase
  endfunction

  // gate sums on and next to the clip points, rounding ties and the score clamp
  // verilog_format: off
  localparam longint Targets[31] = '{
      -65536, -40000, -32769, -32768, -32767, -32640, -32384, -16385, -16384, -16383,
      -24, -8, -2, -1, 0, 1, 2, 8, 24, 128, 384,
      16383, 16384, 16385, 32639, 32640, 32767, 32768, 32769, 40000, 65000};
  // verilog_format: on

  function automatic longint target_sum();
    if ($urandom_range(0, 3) == 0) return longint'($urandom_range(0, 130000)) - 65000;
    return Targets[$urandom_range(0, $size(Targets)-1)];
  endfunction

  // With activations 1 and 256 on two inputs, z = 512 b + 256 w1 + w0 reaches any target.
  function automatic void split_target(input longint target, output logic [7:0] bias,
                                       output logic [7:0] weight_one,
                                       output logic [7:0] weight_256);
    longint b = floor_pow2(target, 9);
    longint remainder = target - 512 * b;
    longint w256 = remainder / 256;
    longint w1 = remainder % 256;
    if (w1 >= 128) begin
      w1   = w1 - 256;
      w256 = w256 + 1;
    end
    bias       = 8'(b);
    weight_one = 8'(w1);
    weight_256 = 8'(w256);
  endfunction

  function automatic void set_byte(inout logic [RowDataBits-1:0] row, input int index,
                                   input logic [7:0] value);
    row[8*index+:8] = value;
  endfunction

  function automatic plan_t idle_entry(input bit hold);
    plan_t entry;
    entry            = '0;
    entry.hold_state = hold;
    entry.group      = -1;
    entry.upset_lane = -1;
    return entry;
  endfunction

  function automatic void push_gap(input int cycles, input bit hold);
    for (int n = 0; n < cycles; n++) plan_queue.push_back(idle_entry(hold));
  endfunction

  // A step or head of one slot, repeated with the next rotations when it forms a group.
  function automatic void plan_step();
    plan_t          step       [$];
    plan_t          entry;
    int             mode;
    int             count;
    int             repeats;
    int             group;
    int             rotation;
    bit             head;
    bit             sequential;
    lul_tag_t       tag;
    logic     [7:0] bias;
    logic     [7:0] weight_one;
    logic     [7:0] weight_256;
    int             sign;
    int             choice;

    mode       = $urandom_range(0, Modes - 1);
    head       = ($urandom_range(0, 5) == 0);
    count      = head ? 1 : (($urandom_range(0, 3) == 0) ? $urandom_range(1, 8) : Units);
    sequential = ($urandom_range(0, 3) != 0);
    repeats    = ($urandom_range(0, 4) == 0) ? $urandom_range(2, Rotations) : 1;
    rotation   = $urandom_range(0, Rotations - 1);
    group      = -1;
    if (repeats > 1) group = next_group++;

    tag       = '0;
    tag.slot  = 1'($urandom());
    tag.gen   = 2'($urandom());
    tag.head  = head;
    tag.bank  = 1'($urandom());
    tag.h_src = ($urandom_range(0, 1) == 0) ? HSrcLatest : HSrcCommitted;
    tag.pass  = 2'($urandom_range(0, 2));

    // idle cycles ahead of the step, long enough at times for both gates to close
    choice    = $urandom_range(0, 9);
    case (choice)
      0, 1, 2, 3: push_gap(0, 1'b0);
      4, 5, 6: push_gap($urandom_range(1, 3), 1'b0);
      default: push_gap($urandom_range(4, 10), 1'b0);
    endcase

    for (int n = 0; n < count; n++) begin
      entry = idle_entry(group >= 0);
      entry.valid = 1'b1;
      entry.tag = tag;
      entry.tag.unit = head ? '0 : (sequential ? UnitWidth'(n) : UnitWidth'($urandom()));
      entry.tag.step_first = (n == 0) || ($urandom_range(0, 15) == 0);
      entry.fetch_error = ($urandom_range(0, 19) == 0);
      entry.group = group;
      entry.index = n;

      // activations for the step
      entry.drive_inputs = entry.tag.step_first;
      entry.x = ($urandom_range(0, 2) == 0) ? lul_x_vec_t'({$urandom(), $urandom()}) :
          record_x($urandom_range(0, 63));
      entry.h = random_h();
      case (mode)
        ModeTargeted: begin
          if (head) begin
            entry.h[0] = ActWidth'(1);
            entry.h[1] = ActWidth'(256);
          end else begin
            entry.x[0] = ActWidth'(1);
            entry.x[1] = ActWidth'(256);
          end
        end
        ModeExtreme: begin
          for (int k = 0; k < InputsX; k++) entry.x[k] = extreme_activation();
          for (int u = 0; u < Units; u++) entry.h[u] = extreme_activation();
        end
        ModeSaturation: entry.x = record_x(63);
        default: ;
      endcase

      // Every issue of a rotation group writes its row, because a unit may come twice in a step
      // and the replay must read the same row each time.
      entry.write_row = (mode != ModeRandom) || (group >= 0) || ($urandom_range(0, 1) == 0);
      entry.row_data  = random_row();
      case (mode)
        ModeTargeted: begin
          if (head) begin
            for (int j = 0; j <= Units; j++) set_byte(entry.row_data, j, 8'h00);
            split_target(target_sum(), bias, weight_one, weight_256);
            set_byte(entry.row_data, 0, weight_one);
            set_byte(entry.row_data, 1, weight_256);
            set_byte(entry.row_data, Units, bias);
          end else begin
            for (int j = 0; j < Lanes + Gates; j++) set_byte(entry.row_data, j, 8'h00);
            for (int g = 0; g < Gates; g++) begin
              split_target(target_sum(), bias, weight_one, weight_256);
              set_byte(entry.row_data, g, weight_one);
              set_byte(entry.row_data, Gates + g, weight_256);
              set_byte(entry.row_data, Lanes + g, bias);
            end
          end
        end
        ModeExtreme: begin
          for (int j = 0; j < Lanes + Gates; j++) set_byte(entry.row_data, j, extreme_byte());
        end
        ModeSaturation: begin
          for (int j = 0; j < Lanes; j++) begin
            set_byte(entry.row_data, j, 8'($urandom_range(0, 15) - 8));
          end
          for (int g = 0; g < Gates; g++) begin
            sign = (g < 2 || $urandom_range(0, 1) == 0) ? 1 : -1;
            set_byte(entry.row_data, Gates + g, (sign > 0) ? 8'h7f : 8'h80);
            set_byte(entry.row_data, Lanes + g, (sign > 0) ? 8'h7f : 8'h80);
          end
        end
        default: ;
      endcase
      step.push_back(entry);

      if (n + 1 < count && $urandom_range(0, 9) == 0) begin
        for (int m = $urandom_range(1, 5); m > 0; m--) step.push_back(idle_entry(group >= 0));
      end
    end

    // rotation group, the same inputs with each rotation in turn
    for (int r = 0; r < repeats; r++) begin
      for (int n = 0; n < step.size(); n++) begin
        entry = step[n];
        if (entry.valid) begin
          entry.tag.rotation = 2'((rotation + r) % Rotations);
          if (group >= 0) entry.tag.pass = 2'(r);
        end
        plan_queue.push_back(entry);
      end
      if (group >= 0) push_gap($urandom_range(0, 5), 1'b1);
    end
    if (group >= 0) push_gap(5, 1'b1);
  endfunction

  // An end-cap step, pass 0 at rotation 0 and pass 1 at rotation 1, with one lane register bit
  // flipped during pass 0. The flip must reach the rest of pass 0 and nothing of pass 1.
  function automatic void plan_lane_upset();
    plan_t    entry;
    plan_t    step[$];
    lul_tag_t tag;
    int       upset_unit;

    tag       = '0;
    tag.slot  = 1'($urandom());
    tag.gen   = 2'($urandom());
    tag.bank  = 1'($urandom());
    tag.h_src = ($urandom_range(0, 1) == 0) ? HSrcLatest : HSrcCommitted;

    // The flip reaches the units after upset_unit, so unit 7 is left out.
    upset_unit = $urandom_range(0, Units - 2);
    push_gap($urandom_range(0, 4), 1'b0);

    for (int n = 0; n < Units; n++) begin
      entry                 = idle_entry(1'b0);
      entry.valid           = 1'b1;
      entry.tag             = tag;
      entry.tag.unit        = UnitWidth'(n);
      entry.tag.step_first  = (n == 0);
      entry.drive_inputs    = (n == 0);
      entry.x               = record_x($urandom_range(0, 63));
      entry.h               = random_h();
      entry.write_row       = 1'b1;
      entry.row_data        = random_row();
      entry.index           = n;
      step.push_back(entry);
    end
    for (int n = 1; n < Units; n++) begin
      step[n].x = step[0].x;
      step[n].h = step[0].h;
    end

    for (int pass = 0; pass < 2; pass++) begin
      for (int n = 0; n < Units; n++) begin
        entry              = step[n];
        entry.tag.pass     = 2'(pass);
        entry.tag.rotation = 2'(pass);
        if (pass == 1) entry.tag.h_src = HSrcCommitted;
        if (pass == 0 && n == upset_unit) begin
          entry.upset_lane = $urandom_range(0, Inputs - 1);
          entry.upset_bit  = $urandom_range(0, ActWidth - 1);
        end
        plan_queue.push_back(entry);
      end
    end
    push_gap(5, 1'b0);
  endfunction

  // ==========================================================================
  // Lane register upsets
  // ==========================================================================

  bit          upset_pending = 1'b0;
  int          upset_lane;
  int          upset_bit;
  bit          upset_compare = 1'b0;
  int unsigned cover_lane_upset = 0;
  int unsigned cover_lane_upset_seen = 0;

  function automatic void flip_model(input int lane, input int position);
    logic [ActWidth-1:0] value;
    value = ActWidth'(activation_model[lane]);
    value[position] = !value[position];
    activation_model[lane] = longint'($signed(value));
  endfunction

  // deposit in the middle of a multiply cycle
  always @(negedge clk) begin
    if (upset_pending) begin
      u_mac_array.input_activation_q[upset_lane][upset_bit] =
          !u_mac_array.input_activation_q[upset_lane][upset_bit];
      upset_pending = 1'b0;
    end
  end

  // ==========================================================================
  // Refresh and upsets of one valid copy
  // ==========================================================================

  // One copy of a voted valid is flipped only while all copies agree, so the
  // vote must hide every flip and no check may see it. The copies' own
  // assertion would report a flip that lands after a load.
  int unsigned cover_copy_upset = 0;

  initial begin
    $assertoff(0, u_mac_array.u_stage_valid);
    $assertoff(0, u_activation.u_result_valid);
  end

  always @(negedge clk) begin
    int              copy;
    logic [2:0][3:0] stage_valids;
    logic [2:0]      result_valids;

    refresh <= rst_n && ($urandom_range(0, 31) == 0);
    if (rst_n && $urandom_range(0, 15) == 0) begin
      copy          = $urandom_range(0, 2);
      stage_valids  = u_mac_array.u_stage_valid.copy_q;
      result_valids = u_activation.u_result_valid.copy_q;
      if ($urandom_range(0, 1) == 0) begin
        if (stage_valids[0] == stage_valids[1] && stage_valids[1] == stage_valids[2]) begin
          u_mac_array.u_stage_valid.copy_q[copy] =
              stage_valids[copy] ^ (4'd1 << $urandom_range(0, 3));
          cover_copy_upset++;
        end
      end else if (result_valids[0] == result_valids[1] && result_valids[1] == result_valids[2]) begin
        u_activation.u_result_valid.copy_q[copy] = !result_valids[copy];
        cover_copy_upset++;
      end
    end
  end

  // ==========================================================================
  // Checks of one cycle
  // ==========================================================================

  plan_t                                         current;
  sums_expect_t                                  sums_queue    [$];
  result_expect_t                                result_queue  [$];
  logic           [           2:0]               issue_history;
  int                                            cycle;
  int                                            idle_run;
  logic           [     Gates-1:0][SigWidth-1:0] group_sums    [int];
  logic           [HiddenBits-1:0]               group_results [int];
  lul_issue_t                                    announced;
  plan_t                                         deferred;
  logic           [ RowDataBits-1:0]             deferred_row;
  int                                            deferred_due;
  bit                                            deferred_late;
  bit                                            deferred_valid;
  lul_c_vec_t     [     Slots-1:0]               c_announced;

  // the part of a result that rotation must not change
  function automatic logic [HiddenBits-1:0] result_value(input lul_result_t value);
    return {value.h, value.c, value.score};
  endfunction

  function automatic void observe();
    sums_expect_t   expected_sums;
    result_expect_t expected_result;
    lul_h_vec_t     h_selected;
    lul_c_vec_t     c_slot;
    longint         c_previous;
    int             row;
    int             key;
    bit             sums_due;
    bit             result_due;

    // fetch request
    row = current.tag.head ? HeadRow : int'(current.tag.unit);
    check(fetch_req.valid === issue.valid, $sformatf(
          "cycle %0d: fetch valid %b, issue valid %b", cycle, fetch_req.valid, issue.valid));
    if (issue.valid) begin
      check(fetch_req.bank === current.tag.bank && fetch_req.row === RowWidth'(row), $sformatf(
            "cycle %0d: fetch %h, expected row %0d", cycle, fetch_req, row));
    end

    // roots open while a bundle is in flight
    result_due = (result_queue.size() != 0) && (result_queue[0].due == cycle);
    check(u_mac_array.in_flight === (issue.valid || (|issue_history)), $sformatf(
          "cycle %0d: MAC roots wake %b", cycle, u_mac_array.in_flight));
    check(result.valid === result_due, $sformatf(
          "cycle %0d: result valid %b", cycle, result.valid));

    // gate coverage
    if (u_mac_array.g_copy_root[0].u_copy_root_gate.enable_i === 1'b0
        && u_activation.g_copy_root[0].u_copy_root_gate.enable_i === 1'b0) cover_gate_closed++;
    if (issue.valid && idle_run >= 4) cover_issue_after_close++;
    idle_run = issue.valid ? 0 : idle_run + 1;

    // The issue of the previous cycle reads unit 7 of the newest h in this one.
    if (deferred_valid) begin
      if (deferred_late) begin
        activation_model[Inputs-1] = longint'($signed(h_latest[deferred.tag.slot][Units-1]));
      end
      sums_queue.push_back(expect_sums(deferred, deferred_row, deferred_due));
      if (upset_compare) begin
        expected_sums = sums_queue[$];
        flip_model(upset_lane, upset_bit);
        if (expect_sums(deferred, deferred_row, deferred_due).sums.gate
            != expected_sums.sums.gate) begin
          cover_lane_upset_seen++;
        end
        flip_model(upset_lane, upset_bit);
        upset_compare = 1'b0;
      end

      // The next issue multiplies in this cycle, so the flip at the coming falling edge is its own.
      if (deferred.upset_lane >= 0) begin
        upset_lane    = deferred.upset_lane;
        upset_bit     = deferred.upset_bit;
        upset_pending = 1'b1;
        upset_compare = 1'b1;
        flip_model(upset_lane, upset_bit);
        cover_lane_upset++;
      end
      deferred_valid = 1'b0;
    end

    // reference for the issue of this cycle
    if (issue.valid) begin
      if (current.tag.step_first) begin
        h_selected = (current.tag.h_src == HSrcLatest) ? h_latest[current.tag.slot]
                                                       : h_committed[current.tag.slot];
        for (int k = 0; k < InputsX; k++) begin
          activation_model[k] = longint'($signed(x_vec[k]));
        end
        for (int u = 0; u < Units; u++) begin
          activation_model[InputsX+u] = longint'($signed(h_selected[u]));
        end
      end
      cover_rotation[current.tag.rotation]++;
      deferred       = current;
      deferred_row   = param_row[current.tag.bank][row];
      deferred_due   = cycle + 3;
      deferred_late  = current.tag.step_first && (current.tag.h_src == HSrcLatest);
      deferred_valid = 1'b1;
    end
    issue_history = {issue_history[1:0], issue.valid};

    // gate sums
    sums_due = (sums_queue.size() != 0) && (sums_queue[0].due == cycle);
    if (sums_due) begin
      expected_sums = sums_queue.pop_front();
      check(sums.valid === 1'b1 && sums.tag === expected_sums.sums.tag
            && sums.param_error === expected_sums.sums.param_error
            && sums.gate === expected_sums.sums.gate, $sformatf(
            "cycle %0d: sums %h, expected %h", cycle, sums, expected_sums.sums));
      check(digit_value(sums.input_digits) == longint'(expected_sums.sums.gate[0]), $sformatf(
            "cycle %0d: digits %h do not make i = %0d", cycle, sums.input_digits,
            expected_sums.sums.gate[0]));
      if (expected_sums.sums.param_error) cover_param_error++;

      if (expected_sums.group >= 0) begin
        key = expected_sums.group * 64 + expected_sums.index;
        if (group_sums.exists(key)) begin
          cover_rotation_compare++;
          check(sums.gate === group_sums[key], $sformatf(
                "cycle %0d: sums of rotation %0d differ", cycle, sums.tag.rotation));
        end else begin
          group_sums[key] = sums.gate;
        end
      end

      check(announced.valid === 1'b1 && announced.tag === expected_sums.sums.tag, $sformatf(
            "cycle %0d: sums announced as %h", cycle, announced));

      // The unit's c is read in the cycle that announces the sums.
      c_slot          = c_announced[expected_sums.sums.tag.slot];
      c_previous      = longint'($signed(c_slot[expected_sums.sums.tag.unit]));
      expected_result = expect_result(expected_sums, c_previous);
      result_queue.push_back(expected_result);
    end else begin
      check(sums.valid === 1'b0, $sformatf("cycle %0d: unexpected sums", cycle));
      check(announced.valid === 1'b0, $sformatf("cycle %0d: sums announced, none due", cycle));
    end
    announced   = sums_next;
    c_announced = c_committed;

    // results
    if (result_due) begin
      expected_result = result_queue.pop_front();
      check(result === expected_result.result, $sformatf(
            "cycle %0d: result %h, expected %h", cycle, result, expected_result.result));

      if (expected_result.group >= 0) begin
        key = expected_result.group * 64 + expected_result.index;
        if (group_results.exists(key)) begin
          check(result_value(result) === group_results[key], $sformatf(
                "cycle %0d: result of rotation %0d differs", cycle, result.tag.rotation));
        end else begin
          group_results[key] = result_value(result);
        end
      end
    end else begin
      check(result.valid === 1'b0, $sformatf("cycle %0d: unexpected result", cycle));
    end
  endfunction

  // ==========================================================================
  // Inputs of the next cycle
  // ==========================================================================

  int    hold_cycles = 0;
  plan_t last_driven;

  task automatic drive(input bit running);
    plan_t                                     entry;
    lul_h_vec_t                                h_next         [    2] [Slots];
    lul_x_vec_t                                x_next;
    int                                        choice;
    int                                        row;
    bit                                        source;
    lul_c_vec_t                                c_next         [Slots];

    if (running && plan_queue.size() == 0) begin
      if ($urandom_range(0, 9) == 0) plan_lane_upset();
      else plan_step();
    end
    entry = (plan_queue.size() != 0) ? plan_queue.pop_front() : idle_entry(1'b0);

    // issue, X while idle
    issue.valid     <= entry.valid;
    issue.tag       <= entry.valid ? entry.tag : 'x;
    fetch_error     <= entry.valid ? entry.fetch_error : 1'($urandom());
    fetch_corrected <= 1'($urandom());
    row = entry.tag.head ? HeadRow : int'(entry.tag.unit);
    if (entry.valid && entry.write_row) param_row[entry.tag.bank][row] <= entry.row_data;

    // activations, fresh every cycle so only the step's first cycle may load them
    x_next = lul_x_vec_t'({$urandom(), $urandom()});
    for (int s = 0; s < Slots; s++) begin
      h_next[0][s] = random_h();
      h_next[1][s] = random_h();
    end
    // Unit 7 of the newest h is presented only in the cycle after the issue, when it is read.
    if (entry.valid && entry.drive_inputs) begin
      x_next = entry.x;
      source = (entry.tag.h_src == HSrcLatest);
      h_next[source][entry.tag.slot] = entry.h;
      if (source) h_next[1][entry.tag.slot][Units-1] = random_activation();
    end
    if (last_driven.valid && last_driven.drive_inputs && last_driven.tag.h_src == HSrcLatest) begin
      h_next[1][last_driven.tag.slot][Units-1] = last_driven.h[Units-1];
    end
    last_driven = entry;
    x_vec <= x_next;
    for (int s = 0; s < Slots; s++) begin
      h_committed[s] <= h_next[0][s];
      h_latest[s]    <= h_next[1][s];
    end

    // committed cell state, held across a rotation group
    if (entry.hold_state) hold_cycles = 5;
    if (hold_cycles > 0) begin
      hold_cycles--;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        for (int u = 0; u < Units; u++) begin
          choice = $urandom_range(0, 11);
          case (choice)
            0: c_next[s][u] = CellWidth'(-2048);
            1: c_next[s][u] = CellWidth'(2047);
            2: c_next[s][u] = CellWidth'(-2047);
            3: c_next[s][u] = CellWidth'(2046);
            4: c_next[s][u] = CellWidth'(1024 + $urandom_range(0, 2) - 1);
            5: c_next[s][u] = CellWidth'(-1024 + $urandom_range(0, 2) - 1);
            default: c_next[s][u] = CellWidth'($urandom());
          endcase
        end
        c_committed[s] <= c_next[s];
      end
    end

    current <= entry;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int unsigned cycles;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < ParamRows; r++) param_row[b][r] = random_row();
    end
    for (int r = 0; r < Rotations; r++) cover_rotation[r] = 0;
    issue           = '0;
    current         = idle_entry(1'b0);
    fetch_error     = 1'b0;
    fetch_corrected = 1'b0;
    x_vec           = '0;
    h_committed     = '0;
    h_latest        = '0;
    c_committed     = '0;
    issue_history   = '0;
    idle_run        = 0;
    announced       = '0;
    deferred_valid  = 1'b0;
    last_driven     = idle_entry(1'b0);
    c_announced     = '0;

    refresh         = 1'b0;
    rst_n           = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // A step still planned at the end runs to completion before the drain.
    for (cycle = 0; cycle < int'(cycles) || plan_queue.size() != 0; cycle++) begin
      @(posedge clk);
      observe();
      drive(cycle < int'(cycles));
    end
    repeat (Drain) begin
      @(posedge clk);
      observe();
      drive(1'b0);
      cycle++;
    end

    // everything issued has come out
    check(sums_queue.size() == 0 && result_queue.size() == 0 && plan_queue.size() == 0,
          "expected sums or results left over");

    // every corner was reached
    check(cover_sigmoid_edge_low > 0 && cover_sigmoid_edge_high > 0,
          "hardsigmoid clip points not reached");
    check(cover_sigmoid_below > 0 && cover_sigmoid_above > 0, "hardsigmoid saturation not reached");
    check(cover_tanh_edge_low > 0 && cover_tanh_edge_high > 0, "hardtanh clip points not reached");
    check(cover_tanh_below > 0 && cover_tanh_above > 0, "hardtanh saturation not reached");
    check(cover_cell_tie_even > 0 && cover_cell_tie_odd > 0, "cell rounding ties not reached");
    check(cover_cell_saturate_high > 0 && cover_cell_saturate_low > 0,
          "cell saturation not reached");
    check(cover_hidden_tie_even > 0 && cover_hidden_tie_odd > 0,
          "hidden rounding ties not reached");
    check(cover_hidden_clip_high > 0 && cover_hidden_low > 0, "hidden clip not reached");
    check(cover_score_tie_even > 0 && cover_score_tie_odd > 0, "score rounding ties not reached");
    check(cover_score_clamp > 0, "score clamp not reached");
    check(cover_param_error > 0 && cover_head > 0, "param_error or head not reached");
    check(cover_rotation[0] > 0 && cover_rotation[1] > 0 && cover_rotation[2] > 0,
          "a rotation not reached");
    check(cover_rotation_compare > 0, "no rotation group compared");
    check(cover_gate_closed > 0 && cover_issue_after_close > 0, "clock gate never closed");
    check(cover_lane_upset_seen > 0, "no lane register upset changed a sum");
    check(cover_copy_upset > 0, "no valid copy upset");
    check(sweep_pairs == 1 << (WeightWidth + ActWidth), "Booth rows not swept over all pairs");

    $display("coverage: sigmoid %0d/%0d/%0d/%0d tanh %0d/%0d/%0d/%0d", cover_sigmoid_edge_low,
             cover_sigmoid_edge_high, cover_sigmoid_below, cover_sigmoid_above,
             cover_tanh_edge_low, cover_tanh_edge_high, cover_tanh_below, cover_tanh_above);
    $display("coverage: cell ties %0d/%0d saturation %0d/%0d hidden ties %0d/%0d clip %0d/%0d",
             cover_cell_tie_even, cover_cell_tie_odd, cover_cell_saturate_high,
             cover_cell_saturate_low, cover_hidden_tie_even, cover_hidden_tie_odd,
             cover_hidden_clip_high, cover_hidden_low);
    $display("coverage: score ties %0d/%0d clamp %0d heads %0d param errors %0d",
             cover_score_tie_even, cover_score_tie_odd, cover_score_clamp, cover_head,
             cover_param_error);
    $display("coverage: rotations %0d/%0d/%0d compared %0d gate closed %0d issues after close %0d",
             cover_rotation[0], cover_rotation[1], cover_rotation[2], cover_rotation_compare,
             cover_gate_closed, cover_issue_after_close);
    $display("coverage: lane upsets %0d, %0d of them changed a sum", cover_lane_upset,
             cover_lane_upset_seen);
    $display("coverage: valid copy upsets %0d", cover_copy_upset);
    $display("coverage: Booth rows checked for %0d operand pairs", sweep_pairs);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
