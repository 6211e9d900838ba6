// ============================================================================
// lul_output.sv : decision-word formatting and output queue
// ============================================================================

module lul_output
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg      = LulCfgBarrel,
    parameter type      retire_t = lul_retire_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          refresh_i,
    input  retire_t       retire_i,
    output logic          retire_ready_o,
    input  logic          loss_i,
    input  logic          config_error_i,
    output logic          decision_valid_o,
    input  logic          decision_ready_i,
    output lul_decision_t decision_o,
    output logic          sent_o
);

  localparam int unsigned Depth = Cfg.output_depth;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned WordWidth = $bits(lul_decision_t);
  localparam int unsigned PadWidth = DataBits - WordWidth;

  typedef logic [CodeBits-1:0] code_t;
  typedef logic [PtrWidth-1:0] index_t;

  // Pointers carry a wrap bit above the index, so full and empty need no
  // count.
  typedef logic [PtrWidth:0] ptr_t;

  // voted control state
  typedef struct packed {
    logic loss;
    ptr_t read_ptr;
    ptr_t write_ptr;
  } control_t;

  if (Depth != (1 << PtrWidth)) begin : g_depth_check
    $error("lul_output: Cfg.output_depth must be a power of two");
  end

  control_t                     control_q;
  control_t                     control_d;
  logic                         control_load;
  logic                         push;
  logic                         pop;
  logic                         push_lost;
  logic                         root_lost;
  logic                         lap_lost;
  logic                         head_keep;
  ptr_t                         last_ptr;
  logic          [   Depth-1:0] entry_lap;
  logic                         head_lost;
  logic                         head_repair;
  logic                         head_shown;
  code_t                        shadow_q;
  logic                         full;
  logic                         empty;
  lul_decision_t                word;
  code_t                        push_code;
  code_t                        storage_q     [Depth];
  code_t                        head_code;
  logic          [DataBits-1:0] head_data;
  logic                         head_single;
  logic                         head_double;
  lul_decision_t                head_word;

  assign push = retire_i.valid && retire_ready_o;
  assign pop  = decision_valid_o && decision_ready_i;

  // ==========================================================================
  // Root gates
  // ==========================================================================

  // The data root clocks the entries and opens for a word coming in or an
  // entry to repair. The shadow of the last word pushed has a root of its own,
  // so one lost edge never reaches both. Each TMR copy has a root of its own,
  // opened for a word in or out, a waiting word, a loss pulse, a repair and
  // the refresh.
  logic       data_wake;
  logic       copy_wake;
  logic       root_clk;
  logic       shadow_root_clk;
  logic [2:0] copy_root_clk;
  logic       loss_pending;

  assign data_wake = retire_i.valid || push_lost || !rst_ni;
  assign copy_wake = retire_i.valid || !empty || loss_i || loss_pending || push_lost || refresh_i ||
                     !rst_ni;

  lul_clock_gate u_root_gate (
      .clk_i        (clk_i),
      .enable_i     (data_wake),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
  );

  lul_clock_gate u_shadow_root_gate (
      .clk_i        (clk_i),
      .enable_i     (retire_i.valid || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (shadow_root_clk)
  );

  for (genvar k = 0; k < 3; k++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (copy_wake),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[k])
    );
  end

  // ==========================================================================
  // Pointers and sticky loss flag
  // ==========================================================================

  // The loss pulses arrive late in the cycle, so they are registered first
  // and every source is delayed alike. A pulse that arrives with a word
  // then belongs to the next word, and one of the cycle before still joins
  // this word.
  logic loss_word;

  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0),
      .CopyClocks(1'b1)
  ) u_loss (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (loss_i || loss_pending),
      .refresh_i (refresh_i),
      .d_i       (loss_i),
      .q_o       (loss_pending)
  );

  assign loss_word = control_q.loss || loss_pending;

  always_comb begin
    control_d           = control_q;
    control_d.loss      = !push && loss_word;
    control_d.read_ptr  = control_q.read_ptr + ptr_t'(pop);
    control_d.write_ptr = control_q.write_ptr + ptr_t'(push);
  end

  assign control_load = push || pop || loss_pending;

  lul_tmr_reg #(
      .T         (control_t),
      .ResetValue(control_t'('0)),
      .CopyClocks(1'b1)
  ) u_control (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (control_load),
      .refresh_i (refresh_i),
      .d_i       (control_d),
      .q_o       (control_q)
  );

  assign empty = (control_q.read_ptr == control_q.write_ptr);
  assign full  = (control_q.read_ptr == (control_q.write_ptr ^ ptr_t'(Depth)));

  // ==========================================================================
  // Word format
  // ==========================================================================

  // config_error_i is taken with the word, so it flags every word queued
  // while the error is raised.
  always_comb begin
    word                     = '0;
    word.bank                = retire_i.bank;
    word.flags.config_error  = config_error_i || retire_i.config_error;
    word.flags.loss          = loss_word;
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

  // Every entry has its own gate, opened by a push to it or its repair, and
  // keeps its hold multiplexer so that an extra edge from an upset gate latch
  // reloads the entry's own word instead of the word being pushed. Beside the
  // word each entry stores the lap bit of the write pointer, which the voted
  // pointer predicts, so a lost edge of the entry gate or of the data root
  // shows as a stale lap at the entry pushed last. The lap resets to 1, the
  // lap that the pointer before the first push names.
  assign last_ptr = control_q.write_ptr - 1'b1;

  for (genvar e = 0; e < Depth; e++) begin : g_entry
    logic entry_write;
    logic entry_repair;
    logic entry_clk;
    logic lap_q;

    assign entry_write  = push && (index_t'(control_q.write_ptr) == index_t'(e));
    assign entry_repair = push_lost && (index_t'(last_ptr) == index_t'(e));

    lul_clock_gate u_clock_gate_entry (
        .clk_i        (root_clk),
        .enable_i     (entry_write || entry_repair),
        .test_enable_i(1'b0),
        .clk_o        (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (entry_write) storage_q[e] <= push_code;
      else if (entry_repair && !head_keep) storage_q[e] <= shadow_q;
    end

    always_ff @(posedge entry_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        lap_q <= 1'b1;
      end else if (entry_write) begin
        lap_q <= control_q.write_ptr[PtrWidth];
      end else if (entry_repair) begin
        lap_q <= last_ptr[PtrWidth];
      end
    end

    assign entry_lap[e] = lap_q;
  end

  assign head_code = storage_q[index_t'(control_q.read_ptr)];

  // ==========================================================================
  // Lost-edge repair
  // ==========================================================================

  // The witness sits behind the data root and toggles on every push, and its
  // twin on the copy roots follows it and notes the push. They differ for
  // one cycle after a push whose edge the data root lost. A stale lap at the
  // entry pushed last means the same for its entry gate. That entry still
  // holds a word of an earlier lap and is written again from the shadow. A
  // push into an empty queue is at the head at once, so the head is held
  // back in the repair cycle. A word already shown at the port was written
  // before it was shown, so a mismatch then comes from an upset witness or
  // lap bit and leaves that word as it is.
  typedef struct packed {
    logic toggle;
    logic pushed;
  } twin_t;

  logic  witness_q;
  twin_t twin_q;
  twin_t twin_d;

  always_ff @(posedge shadow_root_clk) begin
    if (push) shadow_q <= push_code;
  end

  always_ff @(posedge root_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      witness_q <= 1'b0;
    end else if (push) begin
      witness_q <= !witness_q;
    end
  end

  assign twin_d = push ? '{toggle: !witness_q, pushed: 1'b1} : '{toggle: witness_q, pushed: 1'b0};

  lul_tmr_reg #(
      .T         (twin_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_twin (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (push || push_lost),
      .refresh_i (refresh_i),
      .d_i       (twin_d),
      .q_o       (twin_q)
  );

  // head shown and not taken in the cycle before
  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0),
      .CopyClocks(1'b1)
  ) u_head_shown (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (head_shown != (decision_valid_o && !decision_ready_i)),
      .refresh_i (refresh_i),
      .d_i       (decision_valid_o && !decision_ready_i),
      .q_o       (head_shown)
  );

  assign root_lost   = (witness_q != twin_q.toggle) && twin_q.pushed;
  assign lap_lost    = (entry_lap[index_t'(last_ptr)] != last_ptr[PtrWidth]);
  assign push_lost   = root_lost || lap_lost;
  assign head_lost   = push_lost && (control_q.read_ptr + 1'b1 == control_q.write_ptr);
  assign head_keep   = head_lost && head_shown;
  assign head_repair = head_lost && !head_shown;

  assign retire_ready_o   = !full;
  assign decision_valid_o = !empty && !head_repair;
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

  // verilator coverage_off
  // assertions, not design code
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
  // verilator coverage_on

endmodule
