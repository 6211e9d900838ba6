// ============================================================================
// tb_prim.sv : unit testbench of the primitives and output stage
// ============================================================================

module tb_prim;
  import lul_pkg::*;

  // ==========================================================================
  // Clock, reset and bookkeeping
  // ==========================================================================

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  function automatic int unsigned ones(input logic [71:0] value);
    int unsigned count = 0;
    for (int i = 0; i < 72; i++) count += int'(value[i]);
    return count;
  endfunction

  // ==========================================================================
  // SECDED codecs
  // ==========================================================================

  logic [63:0] enc64_data;
  logic [71:0] enc64_code;
  logic [71:0] dec64_code;
  logic [63:0] dec64_data;
  logic        dec64_single;
  logic        dec64_double;
  logic [31:0] enc32_data;
  logic [38:0] enc32_code;
  logic [38:0] dec32_code;
  logic [31:0] dec32_data;
  logic        dec32_single;
  logic        dec32_double;

  lul_secded_enc #(
      .DataWidth(64)
  ) u_enc64 (
      .data_i(enc64_data),
      .code_o(enc64_code)
  );

  lul_secded_dec #(
      .DataWidth(64)
  ) u_dec64 (
      .code_i  (dec64_code),
      .data_o  (dec64_data),
      .single_o(dec64_single),
      .double_o(dec64_double)
  );

  lul_secded_enc #(
      .DataWidth(32)
  ) u_enc32 (
      .data_i(enc32_data),
      .code_o(enc32_code)
  );

  lul_secded_dec #(
      .DataWidth(32)
  ) u_dec32 (
      .code_i  (dec32_code),
      .data_o  (dec32_data),
      .single_o(dec32_single),
      .double_o(dec32_double)
  );

  task automatic encode(input int width, input logic [63:0] data, output logic [71:0] code);
    if (width == 64) begin
      enc64_data = data;
      #1 code = enc64_code;
    end else begin
      enc32_data = data[31:0];
      #1 code = {33'b0, enc32_code};
    end
  endtask

  task automatic decode(input int width, input logic [71:0] code, output logic [63:0] data,
                        output logic single, output logic double);
    if (width == 64) begin
      dec64_code = code;
      #1 data = dec64_data;
      single = dec64_single;
      double = dec64_double;
    end else begin
      dec32_code = code[38:0];
      #1 data = {32'b0, dec32_data};
      single = dec32_single;
      double = dec32_double;
    end
  endtask

  function automatic logic [63:0] random_data(input int width);
    logic [63:0] value = {$urandom(), $urandom()};
    return (width == 64) ? value : {32'b0, value[31:0]};
  endfunction

  // The check columns are read from the encoder one data bit at a time, then
  // held against the rules of a Hsiao code: systematic layout, odd column
  // weight of at least three, distinct columns and a linear encoder. The
  // decoder is then judged only by what it returns.
  task automatic test_secded(input int width);
    int          check_bits = (width == 64) ? 8 : 7;
    int          code_bits = width + check_bits;
    logic [ 7:0] column                                                   [64];
    logic [71:0] code;
    logic [71:0] corrupt;
    logic [63:0] data;
    logic [63:0] decoded;
    logic [ 7:0] expected;
    logic        single;
    logic        double;
    bit          distinct;
    logic [63:0] data_mask = (width == 64) ? '1 : 64'h0000_0000_ffff_ffff;

    // zero code
    encode(width, '0, code);
    check(code == '0, $sformatf("secded%0d: zero data gives code %h", width, code));

    // columns
    for (int i = 0; i < width; i++) begin
      encode(width, 64'(1) << i, code);
      check((code[63:0] & data_mask) == 64'(1) << i, $sformatf(
            "secded%0d: data bit %0d is not systematic", width, i));
      column[i] = 8'(code >> width);
      check(ones(72'(column[i])) % 2 == 1 && ones(72'(column[i])) >= 3, $sformatf(
            "secded%0d: column %0d weight %0d", width, i, ones(72'(column[i]))));
      distinct = 1'b1;
      for (int j = 0; j < i; j++) if (column[j] == column[i]) distinct = 1'b0;
      check(distinct, $sformatf("secded%0d: column %0d repeats", width, i));
    end

    // linearity
    for (int n = 0; n < 64; n++) begin
      data = random_data(width);
      expected = '0;
      for (int i = 0; i < width; i++) if (data[i]) expected ^= column[i];
      encode(width, data, code);
      check(8'(code >> width) == expected && (code[63:0] & data_mask) == data, $sformatf(
            "secded%0d: code of %h is %h", width, data, code));
    end

    // clean words
    for (int n = 0; n < 200; n++) begin
      data = random_data(width);
      encode(width, data, code);
      decode(width, code, decoded, single, double);
      check(decoded == data && !single && !double, $sformatf(
            "secded%0d: clean %h decodes to %h s%b d%b", width, data, decoded, single, double));
    end

    // every single error
    for (int n = 0; n < 12; n++) begin
      data = (n == 0) ? '0 : (n == 1) ? data_mask : random_data(width);
      encode(width, data, code);
      for (int p = 0; p < code_bits; p++) begin
        corrupt = code ^ (72'(1) << p);
        decode(width, corrupt, decoded, single, double);
        check(decoded == data && single && !double, $sformatf(
              "secded%0d: bit %0d of %h gives %h s%b d%b", width, p, data, decoded, single, double
              ));
      end
    end

    // random double errors
    for (int n = 0; n < 2000; n++) begin
      int first = $urandom_range(code_bits - 1);
      int second = $urandom_range(code_bits - 2);
      if (second >= first) second++;
      data = random_data(width);
      encode(width, data, code);
      corrupt = code ^ (72'(1) << first) ^ (72'(1) << second);
      decode(width, corrupt, decoded, single, double);
      check(double && !single, $sformatf(
            "secded%0d: bits %0d, %0d of %h: s%b d%b", width, first, second, data, single, double));
    end
  endtask

  // ==========================================================================
  // CRC-16
  // ==========================================================================

  logic [15:0] crc_in;
  logic [63:0] crc_data;
  logic [15:0] crc_out;

  lul_crc16 u_crc16 (
      .crc_i (crc_in),
      .data_i(crc_data),
      .crc_o (crc_out)
  );

  function automatic logic [15:0] crc_reference(input logic [15:0] crc, input logic [7:0] value);
    crc ^= {value, 8'h00};
    for (int i = 0; i < 8; i++) crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
    return crc;
  endfunction

  task automatic test_crc16();
    byte unsigned text[9] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    logic [15:0] reference;

    // check value
    reference = 16'hffff;
    foreach (text[i]) reference = crc_reference(reference, text[i]);
    check(reference == 16'h29b1, $sformatf("crc16: reference check value %h", reference));

    crc_in = 16'hffff;
    for (int i = 0; i < 8; i++) crc_data[8*i+:8] = text[i];
    #1;
    reference = 16'hffff;
    for (int i = 0; i < 8; i++) reference = crc_reference(reference, text[i]);
    check(crc_out == reference, $sformatf("crc16: \"12345678\" gives %h", crc_out));
    check(crc_reference(crc_out, text[8]) == 16'h29b1, $sformatf(
          "crc16: \"123456789\" gives %h", crc_reference(crc_out, text[8])));

    // random data
    for (int n = 0; n < 500; n++) begin
      crc_in   = 16'($urandom());
      crc_data = {$urandom(), $urandom()};
      #1 reference = crc_in;
      for (int i = 0; i < 8; i++) reference = crc_reference(reference, crc_data[8*i+:8]);
      check(crc_out == reference, $sformatf(
            "crc16: %h over %h gives %h, expected %h", crc_in, crc_data, crc_out, reference));
    end
  endtask

  // ==========================================================================
  // FIFO
  // ==========================================================================

  localparam int unsigned FifoDepth = 5;

  logic        fifo_push;
  logic [15:0] fifo_data_in;
  logic        fifo_full;
  logic        fifo_pop;
  logic [15:0] fifo_data_out;
  logic        fifo_empty;
  logic [ 2:0] fifo_count;

  lul_fifo #(
      .T    (logic [15:0]),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (fifo_push),
      .data_i (fifo_data_in),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_data_out),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  task automatic test_fifo();
    logic [15:0] model[$];
    int unsigned push_percent = 50;
    int unsigned full_pushes = 0;

    for (int cycle = 0; cycle < 4000; cycle++) begin
      @(negedge clk);
      if (cycle % 200 == 0) push_percent = $urandom_range(90, 10);

      check(
          fifo_count == 3'(model.size()) && fifo_empty == (model.size() == 0)
            && fifo_full == (model.size() == FifoDepth),
          $sformatf(
          "fifo: count %0d empty %b full %b, model holds %0d",
          fifo_count,
          fifo_empty,
          fifo_full,
          model.size()
          ));
      if (model.size() != 0) begin
        check(fifo_data_out == model[0], $sformatf(
              "fifo: head %h, expected %h", fifo_data_out, model[0]));
      end

      fifo_pop = (model.size() != 0) && ($urandom_range(99) >= push_percent);
      fifo_push = ((model.size() < FifoDepth) || fifo_pop) && ($urandom_range(99) < push_percent);
      fifo_data_in = 16'($urandom());

      @(posedge clk);
      if (fifo_push && model.size() == FifoDepth) full_pushes++;
      if (fifo_pop) void'(model.pop_front());
      if (fifo_push) model.push_back(fifo_data_in);
    end

    @(negedge clk);
    fifo_push = 1'b0;
    fifo_pop  = 1'b0;
    check(full_pushes > 0, "fifo: no push and pop while full was exercised");
  endtask

  // ==========================================================================
  // Triplicated register
  // ==========================================================================

  // Upsets force the whole packed copy_q, because a force on a select of a
  // variable is not legal.
  typedef logic [11:0] tmr_t;

  localparam tmr_t TmrReset = 12'h5a5;
  localparam tmr_t TmrValue = 12'h3c6;

  logic tmr_enable;
  logic tmr_refresh;
  tmr_t tmr_d;
  tmr_t tmr_q;

  lul_tmr_reg #(
      .T         (tmr_t),
      .ResetValue(TmrReset)
  ) u_tmr (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (tmr_enable),
      .refresh_i(tmr_refresh),
      .d_i      (tmr_d),
      .q_o      (tmr_q)
  );

  function automatic bit tmr_copies_are(input tmr_t value);
    return u_tmr.copy_q[0] == value && u_tmr.copy_q[1] == value && u_tmr.copy_q[2] == value;
  endfunction

  task automatic tmr_step(input logic enable, input logic refresh, input tmr_t d);
    @(negedge clk);
    tmr_enable  = enable;
    tmr_refresh = refresh;
    tmr_d       = d;
    @(negedge clk);
    tmr_enable  = 1'b0;
    tmr_refresh = 1'b0;
  endtask

  task automatic test_tmr();
    tmr_t value = TmrValue;

    check(tmr_q == TmrReset && tmr_copies_are(TmrReset), $sformatf("tmr: reset value %h", tmr_q));

    // load
    tmr_step(1'b1, 1'b0, value);
    check(tmr_q == value && tmr_copies_are(value), $sformatf("tmr: load gives %h", tmr_q));
    tmr_step(1'b0, 1'b0, ~value);
    check(tmr_q == value, $sformatf("tmr: hold gives %h", tmr_q));

    // one copy upset, then refresh
    @(negedge clk);
    force u_tmr.copy_q = {TmrValue, ~TmrValue, TmrValue};
    #1 release u_tmr.copy_q;
    #1;
    check(u_tmr.copy_q[1] == ~value, "tmr: upset copy did not keep its value after release");
    check(tmr_q == value, $sformatf("tmr: vote with one upset copy gives %h", tmr_q));
    @(negedge clk);
    check(tmr_q == value && u_tmr.copy_q[1] == ~value,
          "tmr: upset copy repaired without a refresh");
    tmr_step(1'b0, 1'b1, ~value);
    check(tmr_q == value && tmr_copies_are(value), $sformatf(
          "tmr: refresh leaves copies %h %h %h", u_tmr.copy_q[0], u_tmr.copy_q[1], u_tmr.copy_q[2]
          ));

    // bitwise vote, two copies upset in different bits
    @(negedge clk);
    force u_tmr.copy_q = {TmrValue ^ 12'hf00, TmrValue, TmrValue ^ 12'h00f};
    #1 release u_tmr.copy_q;
    #1;
    check(tmr_q == value, $sformatf("tmr: bitwise vote gives %h", tmr_q));
    tmr_step(1'b0, 1'b1, ~value);
    check(tmr_copies_are(value), "tmr: refresh after bitwise upsets");

    // enable wins over refresh
    @(negedge clk);
    force u_tmr.copy_q = {~TmrValue, TmrValue, TmrValue};
    #1 release u_tmr.copy_q;
    tmr_step(1'b1, 1'b1, 12'h0f0);
    check(tmr_q == 12'h0f0 && tmr_copies_are(12'h0f0), $sformatf(
          "tmr: enable with refresh gives %h", tmr_q));
  endtask

  // The same register on one clock per copy. Copy 1's clock is stopped for
  // one load, which only that copy must miss. The copy checks are off until
  // the refresh has repaired it.
  logic       split_stop;
  logic [2:0] split_clk;
  tmr_t       split_q;

  assign split_clk = {clk, clk && !split_stop, clk};

  lul_tmr_reg #(
      .T         (tmr_t),
      .ResetValue(TmrReset),
      .CopyClocks(1'b1)
  ) u_tmr_split (
      .clk_i     (clk),
      .copy_clk_i(split_clk),
      .rst_ni    (rst_n),
      .enable_i  (tmr_enable),
      .refresh_i (tmr_refresh),
      .d_i       (tmr_d),
      .q_o       (split_q)
  );

  task automatic test_tmr_copy_clocks();
    tmr_t value = 12'h6e1;

    $assertoff(0, u_tmr_split);
    @(negedge clk);
    split_stop = 1'b1;
    tmr_step(1'b1, 1'b0, value);
    split_stop = 1'b0;
    check(u_tmr_split.copy_q[0] == value && u_tmr_split.copy_q[2] == value &&
          u_tmr_split.copy_q[1] != value, "tmr copy clocks: copy 1 loaded on a stopped clock");
    check(split_q == value, $sformatf("tmr copy clocks: vote gives %h", split_q));
    tmr_step(1'b0, 1'b1, ~value);
    check(u_tmr_split.copy_q[1] == value, "tmr copy clocks: refresh missed copy 1");
    @(negedge clk);
    $asserton(0, u_tmr_split);
  endtask

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================

  logic sync_rst_n;
  logic internal_rst_n;

  lul_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_n),
      .rst_no(internal_rst_n)
  );

  task automatic reset_release_check(input string label);
    @(negedge clk);
    #2 sync_rst_n = 1'b1;
    #1 check(!internal_rst_n, {label, ": released before a clock edge"});
    @(posedge clk);
    #1 check(!internal_rst_n, {label, ": released after one edge"});
    @(posedge clk);
    #1 check(internal_rst_n, {label, ": not released after two edges"});
  endtask

  task automatic reset_assert_check(input string label);
    @(posedge clk);
    #2 sync_rst_n = 1'b0;
    #1 check(!internal_rst_n, {label, ": assertion waited for a clock"});
    repeat (3) @(posedge clk);
    #1 check(!internal_rst_n, {label, ": released while rst_ni is low"});
  endtask

  task automatic test_reset_sync();
    check(!internal_rst_n, "reset_sync: not asserted at start");

    // plain release and assertion
    reset_release_check("reset_sync");
    reset_assert_check("reset_sync");

    // one chain stuck in reset
    force u_reset_sync.g_chain[0].chain_q = 2'b00;
    reset_release_check("reset_sync chain 0 stuck low");
    release u_reset_sync.g_chain[0].chain_q;
    repeat (3) @(posedge clk);
    #1
      check(
          internal_rst_n && u_reset_sync.g_chain[0].chain_q == 2'b11,
          "reset_sync: chain 0 did not recover");

    // one chain upset while running
    @(negedge clk);
    force u_reset_sync.g_chain[1].chain_q = 2'b00;
    #1 check(internal_rst_n, "reset_sync: one upset chain asserted the reset");
    @(negedge clk);
    release u_reset_sync.g_chain[1].chain_q;
    repeat (2) @(posedge clk);
    #1 check(u_reset_sync.g_chain[1].chain_q == 2'b11, "reset_sync: upset chain did not recover");

    // one chain stuck released during reset
    reset_assert_check("reset_sync");
    force u_reset_sync.g_chain[2].chain_q = 2'b11;
    repeat (3) @(posedge clk);
    #1 check(!internal_rst_n, "reset_sync: one released chain ended the reset");
    reset_release_check("reset_sync chain 2 stuck high");
    release u_reset_sync.g_chain[2].chain_q;
  endtask

  // ==========================================================================
  // Two-flop synchronizer
  // ==========================================================================

  logic [2:0] sync_d;
  logic [2:0] sync_q;

  lul_sync #(
      .Width     (3),
      .ResetValue(3'b101)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (sync_d),
      .q_o   (sync_q)
  );

  task automatic test_sync();
    logic [2:0] history[$];

    check(sync_q == 3'b101, $sformatf("sync: reset value %b", sync_q));
    history = '{3'b101, 3'b101};
    for (int n = 0; n < 50; n++) begin
      sync_d = 3'($urandom());
      history.push_back(sync_d);
      @(posedge clk);
      #1 void'(history.pop_front());
      check(sync_q == history[0], $sformatf("sync: output %b, expected %b", sync_q, history[0]));
      @(negedge clk);
    end
  endtask

  // ==========================================================================
  // Clock gate
  // ==========================================================================

  logic        gate_enable;
  logic        gate_test_enable;
  logic        gated_clk;
  int unsigned gated_edges = 0;

  lul_clock_gate u_clock_gate (
      .clk_i        (clk),
      .enable_i     (gate_enable),
      .test_enable_i(gate_test_enable),
      .clk_o        (gated_clk)
  );

  always @(posedge gated_clk) gated_edges++;

  task automatic gate_count(input logic enable, input logic test_enable, input int unsigned edges,
                            input string label);
    int unsigned start;
    @(negedge clk);
    gate_enable      = enable;
    gate_test_enable = test_enable;
    start            = gated_edges;
    repeat (10) @(negedge clk);
    check(gated_edges - start == edges, $sformatf(
          "clock_gate %s: %0d edges, expected %0d", label, gated_edges - start, edges));
  endtask

  task automatic test_clock_gate();
    gate_count(1'b0, 1'b0, 0, "closed");
    gate_count(1'b1, 1'b0, 10, "open");
    gate_count(1'b0, 1'b1, 10, "test");

    // enable changes while the clock is high
    gate_count(1'b1, 1'b0, 10, "open");
    @(posedge clk);
    #1 gate_enable = 1'b0;
    #1 check(gated_clk, "clock_gate: enable fall cut the high phase");
    @(posedge clk);
    #1 gate_enable = 1'b1;
    #1 check(!gated_clk, "clock_gate: enable rise made a partial pulse");
    gate_count(1'b0, 1'b0, 0, "closed");
  endtask

  // ==========================================================================
  // RAM
  // ==========================================================================

  localparam int unsigned RamWidth = 52;
  localparam int unsigned RamDepth = 128;

  logic                        ram_write;
  logic [$clog2(RamDepth)-1:0] ram_write_addr;
  logic [        RamWidth-1:0] ram_write_data;
  logic                        ram_read;
  logic [$clog2(RamDepth)-1:0] ram_read_addr;
  logic [        RamWidth-1:0] ram_read_data;

  lul_ram_1r1w #(
      .Width(RamWidth),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i       (clk),
      .write_i     (ram_write),
      .write_addr_i(ram_write_addr),
      .write_data_i(ram_write_data),
      .read_i      (ram_read),
      .read_addr_i (ram_read_addr),
      .read_data_o (ram_read_data)
  );

  task automatic test_ram();
    logic        [RamWidth-1:0] model            [RamDepth];
    bit                         written          [RamDepth];
    logic        [RamWidth-1:0] expected;
    bit                         have_read = 1'b0;
    int unsigned                reads = 0;

    for (int cycle = 0; cycle < 3000; cycle++) begin
      @(negedge clk);
      if (have_read) begin
        check(ram_read_data == expected, $sformatf(
              "ram: read data %h, expected %h", ram_read_data, expected));
      end

      ram_write = ($urandom_range(99) < 60);
      ram_write_addr = 7'($urandom());
      ram_write_data = {$urandom(), $urandom()};
      ram_read_addr = 7'($urandom());
      ram_read       = written[ram_read_addr] && !(ram_write && ram_write_addr == ram_read_addr)
          && ($urandom_range(99) < 50);

      @(posedge clk);
      if (ram_read) begin
        expected  = model[ram_read_addr];
        have_read = 1'b1;
        reads++;
      end
      if (ram_write) begin
        model[ram_write_addr]   = ram_write_data;
        written[ram_write_addr] = 1'b1;
      end
    end

    @(negedge clk);
    ram_write = 1'b0;
    ram_read  = 1'b0;
    check(reads > 500, $sformatf("ram: only %0d reads", reads));
  endtask

  // ==========================================================================
  // Output stage
  // ==========================================================================

  lul_retire_t   retire;
  logic          output_refresh;
  logic          retire_ready;
  logic          loss;
  logic          config_error;
  logic          decision_valid;
  logic          decision_ready;
  lul_decision_t decision;
  logic          sent;

  lul_output #(
      .Cfg(LulCfgBarrel)
  ) u_output (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .refresh_i       (output_refresh),
      .retire_i        (retire),
      .retire_ready_o  (retire_ready),
      .loss_i          (loss),
      .config_error_i  (config_error),
      .decision_valid_o(decision_valid),
      .decision_ready_i(decision_ready),
      .decision_o      (decision),
      .sent_o          (sent)
  );

  // Field order and widths of the decision word, from bit 40 down to bit 0.
  function automatic logic [40:0] expected_word(input lul_retire_t r, input logic loss_flag,
                                                input logic config_flag);
    logic [39:0] body;
    body = {
      r.bank,
      config_flag || r.config_error,
      loss_flag,
      r.input_error,
      r.param_error,
      r.uncorrectable,
      r.corrected,
      r.decision,
      r.score,
      r.hit_count,
      r.road,
      r.crossing
    };
    return {^body, body};
  endfunction

  function automatic lul_retire_t random_retire();
    lul_retire_t r;
    r               = lul_retire_t'({$urandom(), $urandom()});
    r.valid         = 1'b1;
    r.corrected     = ($urandom_range(9) == 0);
    r.uncorrectable = ($urandom_range(9) == 0);
    r.param_error   = ($urandom_range(9) == 0);
    r.input_error   = ($urandom_range(9) == 0);
    return r;
  endfunction

  task automatic test_output();
    logic        [40:0] model                   [$];
    logic               loss_sticky = 1'b0;
    logic        [40:0] previous_word;
    bit                 previous_waiting = 1'b0;
    int unsigned        ready_percent = 50;
    int unsigned        sent_count = 0;
    int unsigned        full_cycles = 0;
    int unsigned        loss_words = 0;
    logic               push;
    logic               pop;

    check($bits(lul_decision_t) == 41, "output: decision word is not 41 bits");
    retire = '0;
    loss = 1'b0;
    config_error = 1'b0;
    decision_ready = 1'b0;

    for (int cycle = 0; cycle < 6000; cycle++) begin
      @(negedge clk);
      if (cycle % 300 == 0) ready_percent = $urandom_range(90, 5);

      // outputs against the model
      check(decision_valid == (model.size() != 0) && retire_ready == (model.size() < 4), $sformatf(
            "output: valid %b ready %b, model holds %0d", decision_valid, retire_ready, model.size()
            ));
      if (model.size() != 0) begin
        check(decision == model[0], $sformatf("output: word %h, expected %h", decision, model[0]));
      end
      if (previous_waiting) begin
        check(decision_valid && decision == previous_word,
              "output: word changed under back-pressure");
      end
      if (!retire_ready) full_cycles++;

      // stimulus, a refused retire is held
      if (!retire.valid || push) begin
        retire = ($urandom_range(99) < 60) ? random_retire() : '0;
      end
      loss = ($urandom_range(99) < 8);
      output_refresh = (cycle % 64 == 63);
      if ($urandom_range(99) < 3) config_error = ~config_error;
      decision_ready = ($urandom_range(99) < ready_percent);

      #1;
      push = retire.valid && retire_ready;
      pop  = decision_valid && decision_ready;
      check(sent == pop, $sformatf("output: sent %b, expected %b", sent, pop));
      previous_waiting = decision_valid && !decision_ready;
      previous_word = decision;

      @(posedge clk);
      if (pop) begin
        void'(model.pop_front());
        sent_count++;
      end
      if (push) begin
        model.push_back(expected_word(retire, loss_sticky, config_error));
        if (loss_sticky) loss_words++;
        loss_sticky = loss;
      end else if (loss) begin
        loss_sticky = 1'b1;
      end
    end

    check(sent_count > 1000 && full_cycles > 100 && loss_words > 50, $sformatf(
          "output: coverage sent %0d full %0d loss %0d", sent_count, full_cycles, loss_words));

    // drain, a refused retire is held until taken
    @(negedge clk);
    loss = 1'b0;
    decision_ready = 1'b1;
    if (retire.valid && !push) begin
      while (!retire_ready) @(negedge clk);
      @(negedge clk);
    end
    retire = '0;
    repeat (6) @(negedge clk);
    check(!decision_valid, "output: queue did not drain");
    decision_ready = 1'b0;
  endtask

  logic [71:0] injected_code;

  // Bit errors are forced onto the queue head. The flag bits are corrected
  // [33] and uncorrectable [34].
  task automatic test_output_errors();
    lul_retire_t        r;
    logic        [40:0] clean;
    logic        [39:0] body;
    int                 flips [] = '{0, 12, 32, 40, 41, 55, 63, 64, 71};

    // clear the sticky loss flag with one word
    loss = 1'b0;
    decision_ready = 1'b1;
    retire = random_retire();
    @(negedge clk);
    retire = '0;
    repeat (2) @(negedge clk);
    check(!decision_valid, "output errors: queue not empty");
    decision_ready = 1'b0;

    r = random_retire();
    r.corrected = 1'b0;
    r.uncorrectable = 1'b0;
    retire = r;
    @(negedge clk);
    retire = '0;
    clean  = expected_word(r, 1'b0, config_error);
    check(decision_valid && decision == clean, $sformatf(
          "output errors: word %h, expected %h", decision, clean));

    // single errors
    foreach (flips[i]) begin
      @(negedge clk);
      injected_code = u_output.head_code ^ (72'(1) << flips[i]);
      force u_output.head_code = injected_code;
      #1 body = clean[39:0] | (40'(1) << 33);
      check(decision == {^body, body}, $sformatf(
            "output errors: bit %0d gives %h, expected %h", flips[i], decision, {^body, body}));
      release u_output.head_code;
      #1 check(decision == clean, "output errors: word not restored");
    end

    // double errors
    foreach (flips[i]) begin
      @(negedge clk);
      injected_code = u_output.head_code ^ (72'(3) << flips[i] % 70);
      force u_output.head_code = injected_code;
      #1
      check(
          decision[34] && !(^decision),
          $sformatf(
              "output errors: bits %0d and %0d give %h", flips[i] % 70, flips[i] % 70 + 1, decision
          ));
      release u_output.head_code;
      #1 check(decision == clean, "output errors: word not restored");
    end

    decision_ready = 1'b1;
    @(negedge clk);
    check(!decision_valid, "output errors: queue did not drain");
    decision_ready = 1'b0;
  endtask

  logic [2:0][6:0] output_copies;  // loss and two 3-bit pointers

  // Every copy of the voted queue state is upset in turn, each time with all
  // bits flipped, one cycle after the last load. The vote masks the copy and
  // the refresh strobe repairs it.
  task automatic test_output_upset();
    lul_retire_t        r;
    logic        [40:0] clean;

    loss = 1'b0;
    decision_ready = 1'b0;
    r = random_retire();
    retire = r;
    @(negedge clk);
    retire = '0;
    r = random_retire();
    retire = r;
    @(negedge clk);
    retire = '0;
    clean = decision;

    for (int copy = 0; copy < 3; copy++) begin
      @(negedge clk);
      output_copies = u_output.u_control.copy_q;
      output_copies[copy] = ~output_copies[copy];
      force u_output.u_control.copy_q = output_copies;
      #1 release u_output.u_control.copy_q;
      @(negedge clk);
      check(decision_valid && retire_ready && decision == clean, $sformatf(
            "output upset: copy %0d changes the port, word %h, expected %h", copy, decision, clean
            ));
      output_refresh = 1'b1;
      @(negedge clk);
      output_refresh = 1'b0;
      output_copies = u_output.u_control.copy_q;
      check(output_copies[0] == output_copies[1] && output_copies[1] == output_copies[2], $sformatf(
            "output upset: copy %0d not repaired by the refresh", copy));
    end

    decision_ready = 1'b1;
    @(negedge clk);
    check(decision_valid && decision != clean, "output upset: second word lost");
    @(negedge clk);
    check(!decision_valid, "output upset: queue did not drain");
    decision_ready = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // cycle watchdog, a hang fails the run
  localparam int unsigned WatchdogCycles = 2_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    failed++;
    $error("watchdog: no finish after %0d cycles", WatchdogCycles);
    $display("tb_prim: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    rst_n            = 1'b0;
    sync_rst_n       = 1'b0;
    fifo_push        = 1'b0;
    fifo_pop         = 1'b0;
    fifo_data_in     = '0;
    tmr_enable       = 1'b0;
    tmr_refresh      = 1'b0;
    split_stop       = 1'b0;
    tmr_d            = '0;
    sync_d           = '0;
    gate_enable      = 1'b0;
    gate_test_enable = 1'b0;
    ram_write        = 1'b0;
    ram_write_addr   = '0;
    ram_write_data   = '0;
    ram_read         = 1'b0;
    ram_read_addr    = '0;
    retire           = '0;
    output_refresh   = 1'b0;
    loss             = 1'b0;
    config_error     = 1'b0;
    decision_ready   = 1'b0;

    test_secded(64);
    test_secded(32);
    test_crc16();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_sync();
    test_fifo();
    test_tmr();
    test_tmr_copy_clocks();
    test_reset_sync();
    test_clock_gate();
    test_ram();
    test_output();
    test_output_errors();
    test_output_upset();

    $display("tb_prim: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
