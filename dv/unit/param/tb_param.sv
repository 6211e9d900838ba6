// ============================================================================
// tb_param.sv : unit testbench of the parameter store
// ============================================================================

module tb_param;
  import lul_pkg::*;

  localparam lul_cfg_t Cfg = LulCfgBarrel;
  localparam int unsigned Copies = Cfg.copies;
  localparam int unsigned MaxLatency = 4;
  localparam int unsigned MaxCheck = 64;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b1;
  logic                        refresh = 1'b0;
  lul_fetch_req_t [Copies-1:0] fetch_req = '0;
  lul_fetch_rsp_t [Copies-1:0] fetch_rsp;
  lul_param_req_t              host_req = '0;
  lul_param_rsp_t              host_rsp;
  logic                        reload = 1'b0;
  logic           [      15:0] crc_expected = '0;
  logic           [ Slots-1:0] slot_busy = '0;
  logic           [ Slots-1:0] slot_bank = '0;
  logic                        bank_active;
  logic                        bank_valid;
  logic                        checking;
  logic                        shadow_held;
  logic                        reload_done;
  logic                        reload_failed;
  logic                        write_refused;
  logic                        fetch_single;
  logic                        fetch_double;
  logic           [       7:0] scrub_interval = 8'd1;
  logic                        scrub_corrected;
  logic                        scrub_double;
  logic                        scrub_tick;

  always #5 clk = ~clk;

  lul_param_store #(
      .Cfg        (Cfg),
      .fetch_req_t(lul_fetch_req_t),
      .fetch_rsp_t(lul_fetch_rsp_t),
      .param_req_t(lul_param_req_t),
      .param_rsp_t(lul_param_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .refresh_i      (refresh),
      .fetch_i        (fetch_req),
      .fetch_o        (fetch_rsp),
      .host_req_i     (host_req),
      .host_rsp_o     (host_rsp),
      .reload_i       (reload),
      .crc_expected_i (crc_expected),
      .scrub_tick_i   (scrub_tick),
      .slot_busy_i    (slot_busy),
      .slot_bank_i    (slot_bank),
      .bank_active_o  (bank_active),
      .bank_valid_o   (bank_valid),
      .checking_o     (checking),
      .shadow_held_o  (shadow_held),
      .reload_done_o  (reload_done),
      .reload_failed_o(reload_failed),
      .write_refused_o(write_refused),
      .fetch_single_o (fetch_single),
      .fetch_double_o (fetch_double),
      .scrub_corrected_o(scrub_corrected),
      .scrub_double_o (scrub_double)
  );

  // Scrub tick every scrub_interval cycles as in the top, none at 0. The
  // refresh strobe comes every 64 cycles, more often than in the top.
  localparam int unsigned RefreshPeriod = 64;

  int unsigned refresh_count = 0;
  int unsigned scrub_count = 0;

  assign scrub_tick = (scrub_interval != 0) && (scrub_count + 1 >= scrub_interval);

  always @(posedge clk) begin
    refresh_count <= (refresh_count == RefreshPeriod - 1) ? 0 : refresh_count + 1;
    refresh       <= (refresh_count == RefreshPeriod - 1);
    scrub_count   <= (scrub_count + 1 >= ((scrub_interval == 0) ? 256 : scrub_interval))
                     ? 0 : scrub_count + 1;
  end

  // scrubber pulses and write-backs, and the cycle of every read
  int unsigned scrub_corrected_count = 0;
  int unsigned scrub_double_count = 0;
  int unsigned scrub_write_count = 0;
  longint      cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      scrub_corrected_count += scrub_corrected;
      scrub_double_count    += scrub_double;
      scrub_write_count     += dut.scrub_write;
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  logic        [7:0] model_bank          [2][ParamBytes];
  logic              model_active = 1'b0;
  logic              model_valid = 1'b0;

  int unsigned       passed = 0;
  int unsigned       failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // CRC-16/CCITT-FALSE, one bit at a time
  function automatic logic [15:0] crc_bytes(logic [7:0] data[], int unsigned count);
    logic [15:0] crc = 16'hFFFF;
    for (int unsigned i = 0; i < count; i++) begin
      crc ^= {data[i], 8'h00};
      for (int b = 0; b < 8; b++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc_bank(logic bank);
    logic [7:0] data[] = new[ParamBytes];
    for (int unsigned a = 0; a < ParamBytes; a++) data[a] = model_bank[bank][a];
    return crc_bytes(data, ParamBytes);
  endfunction

  // expected data of a fetch: row u is bytes 56u..56u+55, the head row bytes 448..463
  function automatic logic [RowDataBits-1:0] model_row(logic bank, int unsigned row);
    logic [RowDataBits-1:0] data = '0;
    int unsigned bytes = (row == HeadRow) ? HeadWords * 8 : RowWords * 8;
    for (int unsigned j = 0; j < bytes; j++) begin
      data[8*j+:8] = model_bank[bank][RowWords*8*row+j];
    end
    return data;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // Inputs change on the falling edge and outputs are read there.
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // One host byte access. Returns the response, checks that its latency never
  // changes, whatever the scrubber does.
  int host_latency = -1;

  task automatic host_access(input logic write, input int unsigned addr, input logic [7:0] wdata,
                             output logic [7:0] rdata, output logic refused);
    int unsigned waited = 0;
    host_req = '{valid: 1'b1, write: write, addr: ParamAddrWidth'(addr), wdata: wdata};
    @(negedge clk);
    host_req = '0;
    while (!host_rsp.valid && waited < MaxLatency) begin
      @(negedge clk);
      waited++;
    end
    check(host_rsp.valid, $sformatf("no host response to address %0d", addr));
    if (host_latency < 0) host_latency = waited;
    check(waited == host_latency, $sformatf(
          "host response after %0d cycles, previously after %0d", waited, host_latency));
    rdata   = host_rsp.rdata;
    refused = host_rsp.refused;
    check(write_refused == (host_rsp.valid && host_rsp.refused),
          "write_refused_o differs from the response");
    @(negedge clk);
    check(!host_rsp.valid, "host response longer than one cycle");
  endtask

  task automatic host_write(int unsigned addr, logic [7:0] wdata, bit expect_refused);
    logic [7:0] rdata;
    logic       refused;
    host_access(1'b1, addr, wdata, rdata, refused);
    check(refused == expect_refused, $sformatf(
          "write to %0d: refused %0b, expected %0b", addr, refused, expect_refused));
    if (!refused && addr < ParamBytes) model_bank[!model_active][addr] = wdata;
  endtask

  task automatic host_read(int unsigned addr, output logic [7:0] rdata);
    logic refused;
    host_access(1'b0, addr, 8'h00, rdata, refused);
    check(!refused, $sformatf("read of %0d refused", addr));
  endtask

  task automatic check_shadow(string what);
    logic [7:0] rdata;
    int unsigned errors = 0;
    for (int unsigned a = 0; a < ParamBytes; a++) begin
      host_read(a, rdata);
      if (rdata !== model_bank[!model_active][a]) errors++;
    end
    check(errors == 0, $sformatf("%s: %0d shadow bytes differ", what, errors));
  endtask

  // Fetch one row on one copy, the other copy fetching a different row.
  task automatic check_fetch(int unsigned copy, logic bank, int unsigned row, bit expect_corrected,
                             bit expect_error, string what);
    logic [RowDataBits-1:0] expected;
    expected = model_row(bank, row);
    for (int unsigned c = 0; c < Copies; c++) begin
      fetch_req[c] = '{
          valid: 1'b1,
          bank: (c == copy) ? bank : !bank,
          row: (c == copy) ? RowWidth'(row) : RowWidth'((row + c) % ParamRows)
      };
    end
    #1;
    if (!expect_error) begin
      check(fetch_rsp[copy].data === expected, $sformatf(
            "%s: copy %0d bank %0d row %0d data", what, copy, bank, row));
    end
    check(fetch_rsp[copy].corrected === expect_corrected, $sformatf(
          "%s: copy %0d bank %0d row %0d corrected flag", what, copy, bank, row));
    check(fetch_rsp[copy].error === expect_error, $sformatf(
          "%s: copy %0d bank %0d row %0d error flag", what, copy, bank, row));
    @(negedge clk);
    fetch_req = '0;
  endtask

  task automatic check_all_rows(string what);
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        for (int unsigned row = 0; row < ParamRows; row++) begin
          check_fetch(copy, bank[0], row, 1'b0, 1'b0, what);
        end
      end
    end
  endtask

  // Pulse reload and wait for the outcome. Checks the bank pointer in the
  // cycle of the done or failed pulse.
  task automatic run_reload(logic [15:0] crc, bit expect_pass, string what);
    int unsigned waited = 0;
    bit          refused = shadow_held || checking;
    crc_expected = crc;
    reload = 1'b1;
    @(negedge clk);
    reload = 1'b0;
    crc_expected = ~crc;  // the store keeps its own copy
    if (refused) begin
      check(reload_failed && !checking, $sformatf("%s: refused at once", what));
    end else begin
      check(checking, $sformatf("%s: check not running", what));
    end
    while (!reload_done && !reload_failed && waited < MaxCheck + 4) begin
      @(negedge clk);
      waited++;
    end
    check(waited <= MaxCheck, $sformatf("%s: check took %0d cycles", what, waited));
    check(reload_done == expect_pass && reload_failed == !expect_pass, $sformatf(
          "%s: done %0b failed %0b", what, reload_done, reload_failed));
    if (expect_pass) begin
      model_active = !model_active;
      model_valid  = 1'b1;
    end
    check(bank_active == model_active && bank_valid == model_valid, $sformatf(
          "%s: bank pointer %0b valid %0b", what, bank_active, bank_valid));
    check(!checking, $sformatf("%s: check still running", what));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset();
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned a = 0; a < ParamBytes; a++) model_bank[b][a] = '0;
    end
    check(!bank_active && !bank_valid && !checking && !shadow_held, "state after reset");
    check_all_rows("after reset");
  endtask

  task automatic test_host_random();
    logic [7:0] rdata;
    for (int i = 0; i < 600; i++) begin
      host_write($urandom_range(ParamBytes - 1), 8'($urandom), 1'b0);
    end
    for (int unsigned a = 0; a < ParamBytes; a += 97) begin
      host_write(a, 8'($urandom), 1'b0);
    end
    check_shadow("random writes");
    host_write(ParamBytes, 8'h5A, 1'b1);
    host_read(ParamBytes + 3, rdata);
    check(rdata == 8'h00, "read past the window");
    check_all_rows("random writes");
  endtask

  // A write during the check is refused, a read is answered.
  task automatic test_reload_pass();
    logic [ 7:0] rdata;
    logic [15:0] crc;
    crc = crc_bank(!model_active);
    crc_expected = crc;
    reload = 1'b1;
    @(negedge clk);
    reload = 1'b0;
    cycles(5);
    check(checking, "check running");
    host_write(17, 8'hA5, 1'b1);
    host_read(300, rdata);
    check(rdata == model_bank[!model_active][300], "read during the check");
    for (int i = 0; i < MaxCheck && !reload_done && !reload_failed; i++) @(negedge clk);
    check(reload_done && !reload_failed, "reload with the right CRC");
    model_active = !model_active;
    model_valid  = 1'b1;
    check(bank_active == model_active && bank_valid, "bank switched with the done pulse");
    @(negedge clk);
    check(!reload_done, "done pulse longer than one cycle");
    check_all_rows("after a passing reload");
  endtask

  task automatic test_reload_fail();
    logic [15:0] crc;
    for (int i = 0; i < 40; i++) host_write($urandom_range(ParamBytes - 1), 8'($urandom), 1'b0);
    crc = crc_bank(!model_active);
    run_reload(crc ^ 16'h0100, 1'b0, "wrong CRC");
    check_all_rows("after a failed reload");
    check_shadow("after a failed reload");
  endtask

  // A second reload while the first check runs fails without stopping it.
  task automatic test_reload_during_check();
    int unsigned waited = 0;
    logic        failed_seen = 1'b0;
    crc_expected = crc_bank(!model_active);
    reload = 1'b1;
    @(negedge clk);
    reload = 1'b0;
    cycles(3);
    reload = 1'b1;
    @(negedge clk);
    reload = 1'b0;
    check(reload_failed, "reload during a check flagged as failed");
    check(checking, "first check goes on");
    while (!reload_done && waited < MaxCheck) begin
      @(negedge clk);
      waited++;
    end
    check(reload_done, "first check passes");
    model_active = !model_active;
    check(bank_active == model_active, "bank switched after the first check");
  endtask

  // A fetch held steady follows a write to its row.
  task automatic test_fetch_follows_write();
    logic              bank;
    int unsigned       addr;
    logic        [7:0] value;
    logic        [7:0] rdata;
    logic              refused;
    bank  = !model_active;
    addr  = RowWords * 8 * 6 + 13;
    value = ~model_bank[bank][addr];
    for (int unsigned c = 0; c < Copies; c++)
      fetch_req[c] = '{valid: 1'b1, bank: bank, row: 4'd6};
    #1;
    check(fetch_rsp[0].data === model_row(bank, 6), "held fetch before the write");
    host_access(1'b1, addr, value, rdata, refused);
    check(!refused, "write under a held fetch");
    model_bank[bank][addr] = value;
    for (int unsigned c = 0; c < Copies; c++) begin
      check(fetch_rsp[c].data === model_row(bank, 6), "held fetch follows the write");
    end
    fetch_req = '0;
    @(negedge clk);
  endtask

  // Writes around the end of a passing check. A request in the cycle of the
  // reload pulse or in the last cycle of the check is refused, one in the
  // first cycle after the switch goes to the former active bank.
  task automatic test_write_at_reload();
    logic        [7:0] rdata;
    logic              refused;
    int unsigned       addr = 123;
    crc_expected = crc_bank(!model_active);

    // request in the cycle of the reload pulse
    host_req = '{valid: 1'b1, write: 1'b1, addr: ParamAddrWidth'(addr), wdata: 8'hEE};
    reload = 1'b1;
    @(negedge clk);
    host_req = '0;
    reload   = 1'b0;
    for (int i = 0; i < MaxLatency && !host_rsp.valid; i++) @(negedge clk);
    check(host_rsp.valid && host_rsp.refused, "write in the cycle of the reload pulse refused");
    for (int i = 0; i < MaxCheck && !reload_done && !reload_failed; i++) @(negedge clk);
    check(reload_done, "reload after a refused write passes");
    model_active = !model_active;

    // request in the last cycle of a check
    crc_expected = crc_bank(!model_active);
    reload = 1'b1;
    @(negedge clk);
    reload = 1'b0;
    for (int i = 0; i < MaxCheck && !(checking && dut.check_last); i++) @(negedge clk);
    host_req = '{valid: 1'b1, write: 1'b1, addr: ParamAddrWidth'(addr), wdata: 8'hEF};
    @(negedge clk);
    host_req = '0;
    check(reload_done, "check ends with the request");
    model_active = !model_active;
    for (int i = 0; i < MaxLatency && !host_rsp.valid; i++) @(negedge clk);
    check(host_rsp.valid && host_rsp.refused, "write in the last cycle of the check refused");
    @(negedge clk);

    // request in the first cycle after the switch
    crc_expected = crc_bank(!model_active);
    reload = 1'b1;
    @(negedge clk);
    reload = 1'b0;
    for (int i = 0; i < MaxCheck && !reload_done; i++) @(negedge clk);
    check(reload_done, "third reload passes");
    model_active = !model_active;
    host_access(1'b1, addr, 8'hF0, rdata, refused);
    check(!refused, "write right after the switch accepted");
    if (!refused) model_bank[!model_active][addr] = 8'hF0;
    check_all_rows("write right after the switch");
  endtask

  // Slots that still hold the former active bank block writes and reloads.
  task automatic test_shadow_held();
    logic [7:0] rdata;
    slot_busy = 2'b01;
    slot_bank = {1'b0, !model_active};
    #1;
    check(shadow_held, "slot on the shadow bank holds it");
    host_write(200, 8'h77, 1'b1);
    host_read(200, rdata);
    check(rdata == model_bank[!model_active][200], "read while held");
    run_reload(crc_bank(!model_active), 1'b0, "reload while held");

    slot_bank = {model_active, model_active};
    slot_busy = 2'b11;
    #1;
    check(!shadow_held, "slots on the active bank do not hold the shadow bank");
    slot_bank = {!model_active, model_active};
    #1;
    check(shadow_held, "second slot holds the shadow bank");
    slot_busy = 2'b01;
    #1;
    check(!shadow_held, "an idle slot holds nothing");
    host_write(200, 8'h78, 1'b0);
    slot_busy = '0;
    check_all_rows("after the hold");
  endtask

  // Force targets need constant indices.
  localparam int unsigned EccWord = RowWords * 3 + 4;
  localparam int unsigned EccRow = 3;

  logic [CodeBits-1:0] forced_code;

  task automatic force_word(logic bank, logic [CodeBits-1:0] code);
    forced_code = code;
    if (bank) force dut.bank_q[1][EccWord] = forced_code;
    else force dut.bank_q[0][EccWord] = forced_code;
  endtask

  task automatic release_word(logic bank);
    if (bank) release dut.bank_q[1][EccWord];
    else release dut.bank_q[0][EccWord];
  endtask

  // Errors forced into a shadow word, then repaired by host writes.
  task automatic test_ecc();
    logic                       bank;
    int unsigned                word;
    int unsigned                row;
    logic        [CodeBits-1:0] stored;
    logic        [         7:0] rdata;
    logic        [        15:0] crc;
    int unsigned                bit_a;
    int unsigned                bit_b;

    bank = !model_active;
    word = EccWord;
    row = EccRow;
    bit_a = $urandom_range(CodeBits - 1);
    bit_b = (bit_a + 1 + $urandom_range(CodeBits - 2)) % CodeBits;
    stored = dut.bank_q[bank][word];

    // single-bit error
    force_word(bank, stored ^ (CodeBits'(1) << bit_a));
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      check_fetch(copy, bank, row, 1'b1, 1'b0, "single-bit error");
      check(fetch_single && !fetch_double, "single-bit error pulse");
    end
    host_read(8 * word + 5, rdata);
    check(rdata == model_bank[bank][8*word+5], "host read corrects a single-bit error");
    release_word(bank);
    host_write(8 * word + 2, model_bank[bank][8*word+2], 1'b0);
    check_fetch(0, bank, row, 1'b0, 1'b0, "single-bit error rewritten");
    check(dut.bank_q[bank][word] == stored, "rewritten word holds the original code");

    // double-bit error, fetch flags it and a reload fails
    force_word(bank, stored ^ (CodeBits'(1) << bit_a) ^ (CodeBits'(1) << bit_b));
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      check_fetch(copy, bank, row, 1'b0, 1'b1, "double-bit error");
      check(fetch_double, "double-bit error pulse");
    end
    crc = crc_bank(bank);
    release_word(bank);
    run_reload(crc, 1'b0, "reload over a double-bit error");

    // A double-bit error in the check bits leaves the data and the CRC intact,
    // and the reload must still fail.
    force_word(bank, stored ^ (CodeBits'(1) << DataBits) ^ (CodeBits'(1) << (CodeBits - 1)));
    check_fetch(0, bank, row, 1'b0, 1'b1, "double-bit error in the check bits");
    release_word(bank);
    run_reload(crc, 1'b0, "reload over a double-bit error in the check bits");
    for (int unsigned b = 0; b < 8; b++) begin
      host_write(8 * word + b, model_bank[bank][8*word+b], 1'b0);
    end
    check_fetch(0, bank, row, 1'b0, 1'b0, "double-bit error rewritten");
    run_reload(crc_bank(bank), 1'b1, "reload after the repair");
    check_all_rows("after the repair");
  endtask

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  // Upsets are deposited into the word, so the design can write it again.
  task automatic deposit(logic bank, int unsigned word, logic [CodeBits-1:0] code);
    dut.bank_q[bank][word] = code;
  endtask

  function automatic int unsigned sweep_cycles();
    return 2 * BankWords * scrub_interval;
  endfunction

  // Waits for the negedge of the cycle in which the scrubber reads the word.
  task automatic wait_scrub_read(logic bank, int unsigned word, string what);
    int unsigned waited = 0;
    while (!(dut.scrub_read && dut.scrub_q.read_bank == bank && dut.scrub_q.read_word == word)
           && waited <= sweep_cycles() + 4) begin
      @(negedge clk);
      waited++;
    end
    check(waited <= sweep_cycles(), $sformatf("%s: word %0d of bank %0d not read in %0d cycles",
                                              what, word, bank, waited));
  endtask

  // Words are read one every SCRUB cycles, 0 to 57 of bank 0, then of bank 1.
  task automatic test_scrub_walk();
    longint      last;
    int unsigned bad_gap = 0;
    int unsigned bad_order = 0;
    logic        bank;
    int unsigned word;
    int unsigned reads;
    int unsigned start_count;

    scrub_interval = 8'd5;
    cycles(8);
    while (!dut.scrub_read) @(negedge clk);
    last = cycle;
    bank = dut.scrub_q.read_bank;
    word = dut.scrub_q.read_word;
    for (int i = 0; i < 2 * BankWords + 3; i++) begin
      @(negedge clk);
      while (!dut.scrub_read) @(negedge clk);
      if (cycle - last != 5) bad_gap++;
      last = cycle;
      if (word == BankWords - 1) begin
        word = 0;
        bank = !bank;
      end else begin
        word++;
      end
      if (dut.scrub_q.read_bank != bank || dut.scrub_q.read_word != word) bad_order++;
    end
    check(bad_gap == 0, $sformatf("scrubber reads %0d times not 5 cycles apart", bad_gap));
    check(bad_order == 0, $sformatf("scrubber reads %0d words out of order", bad_order));

    // SCRUB = 0 stops the scrubber
    scrub_interval = 8'd0;
    reads = 0;
    for (int i = 0; i < 1000; i++) begin
      @(negedge clk);
      reads += dut.scrub_read;
    end
    check(reads == 0, $sformatf("%0d scrubber reads with SCRUB = 0", reads));

    // an error stays while stopped and is corrected once restarted
    start_count = scrub_corrected_count;
    word = 33;
    bank = model_active;
    begin
      logic [CodeBits-1:0] stored = dut.bank_q[bank][word];
      deposit(bank, word, stored ^ (CodeBits'(1) << 9));
      cycles(600);
      check(dut.bank_q[bank][word] == (stored ^ (CodeBits'(1) << 9)), "error kept with SCRUB = 0");
      check(scrub_corrected_count == start_count, "SCRUB_CORRECTED pulse with SCRUB = 0");
      scrub_interval = 8'd2;
      wait_scrub_read(bank, word, "restart");
      cycles(2);
      check(dut.bank_q[bank][word] == stored, "error corrected after a restart");
      check(scrub_corrected_count == start_count + 1, "one SCRUB_CORRECTED pulse after a restart");
    end
  endtask

  // One single-bit error in each bank, in the data and in the check bits.
  task automatic test_scrub_single();
    logic        [CodeBits-1:0] stored;
    logic                       bank;
    int unsigned                word;
    int unsigned                bit_index;
    int unsigned                corrected_before;
    int unsigned                double_before;
    int unsigned                writes_before;

    scrub_interval = 8'd3;
    for (int i = 0; i < 4; i++) begin
      bank = i[0];
      word = $urandom_range(BankWords - 1);
      bit_index = (i < 2) ? $urandom_range(DataBits - 1) : DataBits + $urandom_range(7);
      stored = dut.bank_q[bank][word];
      corrected_before = scrub_corrected_count;
      double_before = scrub_double_count;
      writes_before = scrub_write_count;
      @(negedge clk);
      deposit(bank, word, stored ^ (CodeBits'(1) << bit_index));
      wait_scrub_read(bank, word, "single-bit error");
      @(negedge clk);
      check(dut.bank_q[bank][word] == (stored ^ (CodeBits'(1) << bit_index)),
            "single-bit error still in place in the read cycle");
      @(negedge clk);
      check(dut.bank_q[bank][word] == stored, $sformatf(
            "bank %0d word %0d bit %0d written back corrected in the cycle after the read",
            bank, word, bit_index));
      cycles(2);
      check(scrub_corrected_count == corrected_before + 1 && scrub_double_count == double_before,
            $sformatf("single-bit error: %0d corrected and %0d double pulses",
                      scrub_corrected_count - corrected_before,
                      scrub_double_count - double_before));
      check(scrub_write_count == writes_before + 1, "one write-back");
      check_fetch(0, bank, word / RowWords, 1'b0, 1'b0, "row after a scrubber write-back");
    end
  endtask

  // A double-bit error is counted on every pass and left in place.
  task automatic test_scrub_double();
    logic        [CodeBits-1:0] stored;
    logic        [CodeBits-1:0] broken;
    logic                       bank;
    int unsigned                word;
    int unsigned                corrected_before;
    int unsigned                double_before;
    int unsigned                writes_before;

    scrub_interval = 8'd2;
    bank = model_active;
    word = 50;
    stored = dut.bank_q[bank][word];
    broken = stored ^ (CodeBits'(1) << 3) ^ (CodeBits'(1) << 60);
    corrected_before = scrub_corrected_count;
    double_before = scrub_double_count;
    writes_before = scrub_write_count;
    @(negedge clk);
    deposit(bank, word, broken);
    for (int pass = 0; pass < 2; pass++) begin
      wait_scrub_read(bank, word, "double-bit error");
      cycles(3);
      check(scrub_double_count == double_before + pass + 1, $sformatf(
            "double-bit error pass %0d: %0d SCRUB_DOUBLE pulses", pass,
            scrub_double_count - double_before));
      check(dut.bank_q[bank][word] == broken, "double-bit error left in place");
    end
    check(scrub_corrected_count == corrected_before, "no SCRUB_CORRECTED for a double-bit error");
    check(scrub_write_count == writes_before, "no write-back of a double-bit error");
    deposit(bank, word, stored);
  endtask

  // Host writes that meet a write-back of the shadow bank: the host's write in
  // the write-back cycle or in the read cycle drops the write-back, one to
  // another word makes it wait a cycle.
  typedef enum int {
    MeetWriteBack,
    MeetRead,
    MeetOtherWord
  } meet_e;

  task automatic test_scrub_host(meet_e meet);
    logic        [CodeBits-1:0] stored;
    logic                       bank;
    int unsigned                word;
    int unsigned                host_addr;
    int unsigned                writes_before;
    int unsigned                corrected_before;
    logic        [         7:0] value;
    string                      what;

    what = meet.name();
    scrub_interval = 8'd4;
    bank = !model_active;
    word = 20 + 7 * int'(meet);
    stored = dut.bank_q[bank][word];
    host_addr = (meet == MeetOtherWord) ? 8 * (word + 1) + 6 : 8 * word + 6;
    value = ~model_bank[bank][host_addr];
    @(negedge clk);
    // error in byte 1, host byte 6
    deposit(bank, word, stored ^ (CodeBits'(1) << 13));

    if (meet == MeetRead) begin
      // request in the cycle start_count the read, so the host commits in the read cycle
      while (!(scrub_count == scrub_interval - 2 && dut.scrub_q.read_bank == bank
               && dut.scrub_q.read_word == word))
        @(negedge clk);
    end else begin
      wait_scrub_read(bank, word, what);
    end
    writes_before = scrub_write_count;
    corrected_before = scrub_corrected_count;
    host_write(host_addr, value, 1'b0);
    cycles(4);

    check(scrub_corrected_count == corrected_before + 1, {what, ": one SCRUB_CORRECTED pulse"});
    if (meet == MeetOtherWord) begin
      check(scrub_write_count == writes_before + 1, {what, ": write-back made after the wait"});
      check(dut.bank_q[bank][word] == stored, {what, ": word corrected"});
    end else begin
      check(scrub_write_count == writes_before, {what, ": write-back dropped"});
    end
    check_fetch(0, bank, word / RowWords, 1'b0, 1'b0, {what, ": row holds the host byte"});
    if (meet == MeetOtherWord) check_fetch(0, bank, (word + 1) / RowWords, 1'b0, 1'b0,
                                           {what, ": row of the host's word"});
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic void test_crc_model();
    logic [7:0] reference[] = new[9];
    foreach (reference[i]) reference[i] = 8'(8'h31 + i);
    check(crc_bytes(reference, 9) == 16'h29B1, "CRC model on \"123456789\"");
  endfunction

  // A run that stops making progress fails.
  localparam real Timeout = 1.6e6;

  initial begin
    #(Timeout);
    failed++;
    $error("timeout");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    test_crc_model();

    // a reset with an edge, so flops behind a closed clock gate still reset
    rst_n = 1'b0;

    cycles(3);
    rst_n = 1'b1;
    cycles(2);

    test_reset();
    test_host_random();
    test_fetch_follows_write();
    test_reload_pass();
    test_reload_fail();
    test_reload_during_check();
    test_host_random();
    test_write_at_reload();
    test_shadow_held();
    test_ecc();
    test_scrub_walk();
    test_scrub_single();
    test_scrub_double();
    test_scrub_host(MeetWriteBack);
    test_scrub_host(MeetRead);
    test_scrub_host(MeetOtherWord);
    check_all_rows("after the scrubber tests");
    check_shadow("after the scrubber tests");

    cycles(5);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
