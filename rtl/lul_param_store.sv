// ============================================================================
// lul_param_store.sv : two-bank SECDED parameter store with CRC reload
// ============================================================================

module lul_param_store
  import lul_pkg::*;
#(
    parameter  lul_cfg_t    Cfg         = LulCfgBarrel,
    parameter  type         fetch_req_t = lul_fetch_req_t,
    parameter  type         fetch_rsp_t = lul_fetch_rsp_t,
    parameter  type         param_req_t = lul_param_req_t,
    parameter  type         param_rsp_t = lul_param_rsp_t,
    localparam int unsigned Copies      = Cfg.copies
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    refresh_i,
    input  fetch_req_t [Copies-1:0] fetch_i,
    output fetch_rsp_t [Copies-1:0] fetch_o,
    input  param_req_t              host_req_i,
    output param_rsp_t              host_rsp_o,
    input  logic                    reload_i,
    input  logic       [      15:0] crc_expected_i,
    input  logic                    scrub_tick_i,
    input  logic       [ Slots-1:0] slot_busy_i,
    input  logic       [ Slots-1:0] slot_bank_i,
    output logic                    bank_active_o,
    output logic                    bank_valid_o,
    output logic                    checking_o,
    output logic                    shadow_held_o,
    output logic                    reload_done_o,
    output logic                    reload_failed_o,
    output logic                    write_refused_o,
    output logic                    fetch_single_o,
    output logic                    fetch_double_o,
    output logic                    scrub_corrected_o,
    output logic                    scrub_double_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned ByteWidth = 3;
  localparam int unsigned LastWord = BankWords - 1;
  localparam logic [15:0] CrcInitial = 16'hFFFF;

  // word-port requesters, lower index wins
  localparam int unsigned Ports = 2;
  localparam int unsigned PortHost = 0;
  localparam int unsigned PortCheck = 1;

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [CodeBits-1:0] code_t;

  code_t bank_q[Banks][BankWords];

  logic bank_active;
  logic bank_valid;
  logic shadow_bank;
  logic shadow_held;

  assign shadow_bank = ~bank_active;

  // ==========================================================================
  // Root gates
  // ==========================================================================

  // The data root opens for every enable of the gates behind it: a fetch, a
  // host access, a check, a scrubber read or write-back and the status
  // pulses. The TMR copies have one root each, opened for their loads and the
  // refresh.
  logic       data_wake;
  logic       copy_wake;
  logic       root_clk;
  logic [2:0] copy_root_clk;

  lul_clock_gate u_root_gate (
      .clk_i        (clk_i),
      .enable_i     (data_wake),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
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
  // Fetch path
  // ==========================================================================

  logic [Copies-1:0][RowWords-1:0] fetch_single;
  logic [Copies-1:0][RowWords-1:0] fetch_double;

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    for (genvar k = 0; k < RowWords; k++) begin : g_word
      code_t fetch_code;

      // Row u holds words 7u..7u+6. The head row holds words 56 and 57, and
      // its remaining words read as the code of zero.
      always_comb begin
        fetch_code = '0;
        for (int unsigned u = 0; u < Units; u++) begin
          if (fetch_i[c].row == RowWidth'(u)) fetch_code = bank_q[fetch_i[c].bank][RowWords*u+k];
        end
        if (k < HeadWords && fetch_i[c].row == RowWidth'(HeadRow)) begin
          fetch_code = bank_q[fetch_i[c].bank][RowWords*HeadRow+k];
        end
      end

      lul_secded_dec #(
          .DataWidth(DataBits)
      ) u_fetch_dec (
          .code_i  (fetch_code),
          .data_o  (fetch_o[c].data[DataBits*k+:DataBits]),
          .single_o(fetch_single[c][k]),
          .double_o(fetch_double[c][k])
      );
    end

    assign fetch_o[c].corrected = fetch_i[c].valid & (|fetch_single[c]);
    assign fetch_o[c].error     = fetch_i[c].valid & (|fetch_double[c]);
  end

  // ==========================================================================
  // Word port: arbiter, multiplexer and decoder
  // ==========================================================================

  typedef struct packed {
    logic       checking;
    logic       issue;
    word_addr_t word;
  } check_state_t;

  check_state_t check_q;

  logic       [   Ports-1:0] port_request;
  logic       [   Ports-1:0] port_grant;
  word_addr_t                port_word;
  logic                      port_bank;
  code_t                     port_code;
  logic       [DataBits-1:0] port_data;
  // A corrected word on this port needs no action.
  // verilator lint_off UNUSEDSIGNAL
  logic                      port_single;
  // verilator lint_on UNUSEDSIGNAL
  logic                      port_double;

  assign port_request[PortHost]  = host_req_i.valid;
  assign port_request[PortCheck] = check_q.issue;
  assign port_grant              = port_request & (~port_request + 1'b1);

  always_comb begin
    port_word = '0;
    port_bank = shadow_bank;
    if (port_grant[PortHost]) begin
      port_word = host_req_i.addr[ParamAddrWidth-1:ByteWidth];
    end else if (port_grant[PortCheck]) begin
      port_word = check_q.word;
    end
  end

  assign port_code = (port_word < WordAddrWidth'(BankWords)) ? bank_q[port_bank][port_word] : '0;

  lul_secded_dec #(
      .DataWidth(DataBits)
  ) u_port_dec (
      .code_i  (port_code),
      .data_o  (port_data),
      .single_o(port_single),
      .double_o(port_double)
  );

  // port result, one cycle after the grant
  logic                      port_valid_q;
  logic                      port_owner_q;
  word_addr_t                port_word_q;
  logic       [DataBits-1:0] port_data_q;
  logic                      port_double_q;

  // The word port and the host byte access share one gate, which stays open
  // until the host response has ended.
  param_rsp_t host_rsp_q;
  logic       port_clk;

  lul_clock_gate u_clock_gate_port (
      .clk_i        (root_clk),
      .enable_i     ((|port_request) || port_valid_q || host_rsp_q.valid || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (port_clk)
  );

  always_ff @(posedge port_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_owner_q <= 1'b0;
    end else if (port_valid_q || (|port_request)) begin
      port_valid_q <= |port_request;
      port_owner_q <= port_grant[PortCheck];
    end
  end

  always_ff @(posedge port_clk) begin
    if (|port_request) begin
      port_word_q   <= port_word;
      port_data_q   <= port_data;
      port_double_q <= port_double;
    end
  end

  logic host_result;
  logic check_result;

  assign host_result  = port_valid_q && (port_owner_q == 1'(PortHost));
  assign check_result = port_valid_q && (port_owner_q == 1'(PortCheck));

  // ==========================================================================
  // Host byte access
  // ==========================================================================

  logic                 host_write_q;
  logic                 host_refuse_q;
  logic                 host_bank_q;
  logic [ByteWidth-1:0] host_byte_q;
  logic [          7:0] host_wdata_q;

  always_ff @(posedge port_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_write_q  <= 1'b0;
      host_refuse_q <= 1'b0;
      host_bank_q   <= 1'b0;
      host_byte_q   <= '0;
      host_wdata_q  <= '0;
    end else if (host_req_i.valid) begin
      host_write_q  <= host_req_i.write;
      host_refuse_q <= checking_o | shadow_held | (host_req_i.addr >= ParamAddrWidth'(ParamBytes));
      host_bank_q   <= shadow_bank;
      host_byte_q   <= host_req_i.addr[ByteWidth-1:0];
      host_wdata_q  <= host_req_i.wdata;
    end
  end

  // A check that started after the request was sampled also refuses it,
  // because the checker may already have read the word.
  logic                 host_refused;
  logic                 host_commit;
  logic  [DataBits-1:0] merged_data;
  code_t                host_code;

  assign host_refused = host_write_q & (host_refuse_q | checking_o | shadow_held);
  assign host_commit  = host_result & host_write_q & ~host_refused;

  always_comb begin
    merged_data = port_data_q;
    merged_data[8*host_byte_q+:8] = host_wdata_q;
  end

  lul_secded_enc #(
      .DataWidth(DataBits)
  ) u_write_enc (
      .data_i(merged_data),
      .code_o(host_code)
  );

  logic write_refused_q;

  always_ff @(posedge port_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_rsp_q      <= '0;
      write_refused_q <= 1'b0;
    end else if (host_rsp_q.valid || host_result) begin
      host_rsp_q.valid   <= host_result;
      host_rsp_q.refused <= host_result & host_refused;
      host_rsp_q.rdata   <= port_data_q[8*host_byte_q+:8];
      write_refused_q    <= host_result & host_refused;
    end
  end

  assign host_rsp_o      = host_rsp_q;
  assign write_refused_o = write_refused_q;

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  typedef struct packed {
    logic       due;         // a tick met a stalled write-back
    logic       read_bank;
    word_addr_t read_word;
    logic       pending;     // a corrected word waits for its write-back
    logic       write_bank;
    word_addr_t write_word;
  } scrub_state_t;

  scrub_state_t scrub_q;
  scrub_state_t scrub_d;
  logic         scrub_load;

  // own multiplexer, decoder and encoder, read every cycle
  code_t                scrub_code;
  logic  [DataBits-1:0] scrub_data;
  logic                 scrub_single;
  logic                 scrub_double;
  code_t                scrub_corrected;

  assign scrub_code = (scrub_q.read_word < WordAddrWidth'(BankWords))
                    ? bank_q[scrub_q.read_bank][scrub_q.read_word] : '0;

  lul_secded_dec #(
      .DataWidth(DataBits)
  ) u_scrub_dec (
      .code_i  (scrub_code),
      .data_o  (scrub_data),
      .single_o(scrub_single),
      .double_o(scrub_double)
  );

  // The encoder sees the word only when it has a single-bit error, because
  // its code is kept for a write-back alone.
  lul_secded_enc #(
      .DataWidth(DataBits)
  ) u_scrub_enc (
      .data_i(scrub_single ? scrub_data : '0),
      .code_o(scrub_corrected)
  );

  // schedule and write-back
  logic scrub_due;
  logic scrub_read;
  logic scrub_write;
  logic scrub_stall;
  logic host_hits_read;
  logic host_hits_write;

  assign scrub_due = scrub_tick_i | scrub_q.due;

  assign host_hits_read  = host_commit && (host_bank_q == scrub_q.read_bank)
                         && (port_word_q == scrub_q.read_word);
  assign host_hits_write = host_commit && (host_bank_q == scrub_q.write_bank)
                         && (port_word_q == scrub_q.write_word);

  // The banks have one write port. A write-back waits while the host writes
  // another word, and is dropped when the host writes the same word, because
  // the host's word was merged from corrected data and holds a newer byte.
  // A tick that meets the wait is kept and read in the next cycle.
  assign scrub_stall = scrub_q.pending & host_commit & ~host_hits_write;
  assign scrub_write = scrub_q.pending & ~host_commit;
  assign scrub_read  = scrub_due & ~scrub_stall;

  always_comb begin
    scrub_d     = scrub_q;
    scrub_d.due = scrub_due & scrub_stall;

    if (scrub_q.pending && !scrub_stall) scrub_d.pending = 1'b0;

    if (scrub_read) begin
      if (scrub_q.read_word == WordAddrWidth'(LastWord)) begin
        scrub_d.read_word = '0;
        scrub_d.read_bank = ~scrub_q.read_bank;
      end else begin
        scrub_d.read_word = scrub_q.read_word + 1'b1;
      end
      if (scrub_single && !host_hits_read) begin
        scrub_d.pending    = 1'b1;
        scrub_d.write_bank = scrub_q.read_bank;
        scrub_d.write_word = scrub_q.read_word;
      end
    end
  end

  assign scrub_load = scrub_due | scrub_q.pending;

  lul_tmr_reg #(
      .T         (scrub_state_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_scrub_state (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (scrub_load),
      .refresh_i (refresh_i),
      .d_i       (scrub_d),
      .q_o       (scrub_q)
  );

  // The corrected word is held as a code word, so an upset of this register
  // writes back a single-bit error that the next read corrects, never a
  // different valid word. Its address is held in the voted state.
  code_t scrub_code_q;
  logic  scrub_clk;

  lul_clock_gate u_clock_gate_scrub (
      .clk_i        (root_clk),
      .enable_i     (scrub_read),
      .test_enable_i(1'b0),
      .clk_o        (scrub_clk)
  );

  always_ff @(posedge scrub_clk) begin
    if (scrub_read && scrub_single) scrub_code_q <= scrub_corrected;
  end

  // ==========================================================================
  // Parameter words
  // ==========================================================================

  logic  [Banks-1:0][BankWords-1:0] host_enable;
  logic  [Banks-1:0][BankWords-1:0] scrub_enable;
  logic  [Banks-1:0][BankWords-1:0] write_enable;
  code_t                            write_data;

  always_comb begin
    host_enable  = '0;
    scrub_enable = '0;
    if (host_commit && (port_word_q < WordAddrWidth'(BankWords))) begin
      host_enable[host_bank_q][port_word_q] = 1'b1;
    end
    if (scrub_write && (scrub_q.write_word < WordAddrWidth'(BankWords))) begin
      scrub_enable[scrub_q.write_bank][scrub_q.write_word] = 1'b1;
    end
  end

  assign write_enable = host_enable | scrub_enable;
  assign write_data   = host_commit ? host_code : scrub_code_q;

  // Each bank is clocked through one coarse gate that opens for any write to
  // it, and every word keeps its value through its own hold multiplexer. A
  // per-word gate is avoided because a spurious edge from its upset latch
  // would load a foreign codeword that is valid, which SECDED cannot detect.
  // A spurious edge of the bank gate only reloads each word's own value.
  //
  // The gates also open while the reset is asserted. A simulation that starts
  // with the reset already low sees no reset edge, and the scrubber would then
  // read the banks' initial contents as errors. The silicon needs no edge.
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic bank_clk;

    lul_clock_gate u_bank_clock_gate (
      .clk_i        (root_clk),
      .enable_i     ((|write_enable[b]) | ~rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (bank_clk)
    );

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int w = 0; w < BankWords; w++) begin
          bank_q[b][w] <= '0;
        end
      end else begin
        for (int w = 0; w < BankWords; w++) begin
          if (write_enable[b][w]) bank_q[b][w] <= write_data;
        end
      end
    end
  end

  // ==========================================================================
  // Reload check
  // ==========================================================================

  check_state_t check_d;
  logic         check_load;
  logic  [15:0] crc_q;
  logic  [15:0] crc_next;
  logic  [15:0] crc_expected_q;
  logic         check_double_q;
  logic         reload_start;
  logic         reload_refused;
  logic         check_last;
  logic         check_pass;
  logic         check_fail;

  assign reload_start   = reload_i & ~check_q.checking & ~shadow_held;
  assign reload_refused = reload_i & (check_q.checking | shadow_held);

  lul_crc16 u_crc16 (
      .crc_i (crc_q),
      .data_i(port_data_q),
      .crc_o (crc_next)
  );

  assign check_last = check_result && (port_word_q == WordAddrWidth'(LastWord));
  assign check_pass = check_last && (crc_next == crc_expected_q) && !check_double_q && !port_double_q;
  assign check_fail = check_last && !check_pass;

  always_comb begin
    check_d = check_q;
    if (reload_start) begin
      check_d = '{checking: 1'b1, issue: 1'b1, word: '0};
    end else begin
      if (port_grant[PortCheck]) begin
        check_d.issue = (check_q.word != WordAddrWidth'(LastWord));
        check_d.word  = check_q.word + 1'b1;
      end
      if (check_last) check_d.checking = 1'b0;
    end
  end

  assign check_load = reload_start | port_grant[PortCheck] | check_last;

  lul_tmr_reg #(
      .T         (check_state_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_check_state (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (check_load),
      .refresh_i (refresh_i),
      .d_i       (check_d),
      .q_o       (check_q)
  );

  // The CRC, its expected value and the error flag are plain flops. An upset
  // there can only fail a check, which the host repeats.
  logic crc_clk;

  lul_clock_gate u_clock_gate_crc (
      .clk_i        (root_clk),
      .enable_i     (reload_i || check_result || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (crc_clk)
  );

  always_ff @(posedge crc_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_expected_q <= '0;
    end else if (reload_start) begin
      crc_expected_q <= crc_expected_i;
    end
  end

  // A double-bit error in a checked word fails the reload, whatever the CRC.
  always_ff @(posedge crc_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q          <= CrcInitial;
      check_double_q <= 1'b0;
    end else if (reload_start) begin
      crc_q          <= CrcInitial;
      check_double_q <= 1'b0;
    end else if (check_result) begin
      crc_q          <= crc_next;
      check_double_q <= check_double_q | port_double_q;
    end
  end

  assign checking_o = check_q.checking;

  // ==========================================================================
  // Bank pointer
  // ==========================================================================

  typedef struct packed {
    logic valid;
    logic active;
  } bank_state_t;

  bank_state_t bank_state;

  lul_tmr_reg #(
      .T         (bank_state_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_bank_state (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (check_pass),
      .refresh_i (refresh_i),
      .d_i       ('{valid: 1'b1, active: ~bank_active}),
      .q_o       (bank_state)
  );

  assign bank_active = bank_state.active;
  assign bank_valid  = bank_state.valid;

  // slots that started on the former active bank
  always_comb begin
    shadow_held = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      shadow_held |= slot_busy_i[s] & (slot_bank_i[s] == shadow_bank);
    end
  end

  assign bank_active_o = bank_active;
  assign bank_valid_o  = bank_valid;
  assign shadow_held_o = shadow_held;

  // ==========================================================================
  // Status pulses
  // ==========================================================================

  logic reload_done_q;
  logic reload_failed_q;
  logic fetch_single_q;
  logic fetch_double_q;
  logic fetch_single_any;
  logic fetch_double_any;
  logic fetch_valid_any;
  logic scrub_corrected_q;
  logic scrub_double_q;
  logic pulse_clk;

  always_comb begin
    fetch_single_any = 1'b0;
    fetch_double_any = 1'b0;
    fetch_valid_any  = 1'b0;
    for (int c = 0; c < Copies; c++) begin
      fetch_single_any |= fetch_o[c].corrected;
      fetch_double_any |= fetch_o[c].error;
      fetch_valid_any  |= fetch_i[c].valid;
    end
  end

  // The gate is opened by the fetch valid rather than the decoder outputs,
  // to keep the SECDED decode off the enable path.
  lul_clock_gate u_clock_gate_pulse (
      .clk_i        (root_clk),
      .enable_i     (reload_done_q || reload_failed_q || reload_i || check_result || fetch_valid_any
                     || fetch_single_q || fetch_double_q || scrub_corrected_q || scrub_double_q
                     || scrub_read || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (pulse_clk)
  );

  always_ff @(posedge pulse_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_done_q   <= 1'b0;
      reload_failed_q <= 1'b0;
    end else if (reload_done_q || reload_failed_q || check_last || reload_refused) begin
      reload_done_q   <= check_pass;
      reload_failed_q <= check_fail | reload_refused;
    end
  end

  always_ff @(posedge pulse_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_single_q <= 1'b0;
      fetch_double_q <= 1'b0;
    end else if (fetch_single_q || fetch_double_q || fetch_single_any || fetch_double_any) begin
      fetch_single_q <= fetch_single_any;
      fetch_double_q <= fetch_double_any;
    end
  end

  // counted at the read, also when the write-back is dropped later
  always_ff @(posedge pulse_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_corrected_q <= 1'b0;
      scrub_double_q    <= 1'b0;
    end else if (scrub_corrected_q || scrub_double_q || scrub_read) begin
      scrub_corrected_q <= scrub_read & scrub_single;
      scrub_double_q    <= scrub_read & scrub_double;
    end
  end

  assign reload_done_o     = reload_done_q;
  assign reload_failed_o   = reload_failed_q;
  assign fetch_single_o    = fetch_single_q;
  assign fetch_double_o    = fetch_double_q;
  assign scrub_corrected_o = scrub_corrected_q;
  assign scrub_double_o    = scrub_double_q;

  // ==========================================================================
  // Wake terms
  // ==========================================================================

  // A scrubber read falls in a tick or a kept tick, a bank write in a host
  // result or a pending write-back, and a check result in a port result.
  assign data_wake = (|port_request) || port_valid_q || host_rsp_q.valid || reload_i
                  || fetch_valid_any || scrub_due || scrub_q.pending || reload_done_q
                  || reload_failed_q || fetch_single_q || fetch_double_q || scrub_corrected_q
                  || scrub_double_q || !rst_ni;

  assign copy_wake = scrub_load || check_load || refresh_i || !rst_ni;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  // one host request at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_req_i.valid |-> !host_result)
  else $error("lul_param_store: host request while the previous one is in flight");

  // host writes reach the shadow bank only
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|host_enable[bank_active]))
  else $error("lul_param_store: host write to the active bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_enable))
  else $error("lul_param_store: more than one word written");

  // the pointer moves only at the end of a check
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      bank_active
  ) |-> $past(
      check_q.checking && check_pass
  ))
  else $error("lul_param_store: bank pointer moved outside a check");

  for (genvar c = 0; c < Copies; c++) begin : g_fetch_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_i[c].valid |-> fetch_i[c].row <= RowWidth'(
        HeadRow
    ))
    else $error("lul_param_store: fetch of a row past the head row");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reload_done_q && reload_failed_q))
  else $error("lul_param_store: reload both done and failed");

  // scrubber: addresses in range, a write-back flips exactly the corrected bit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (scrub_q.read_word < WordAddrWidth'(BankWords))
                   && (scrub_q.write_word < WordAddrWidth'(BankWords)))
  else $error("lul_param_store: scrubber address past the bank");

  code_t scrub_flip;

  assign scrub_flip = bank_q[scrub_q.write_bank][scrub_q.write_word] ^ scrub_code_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_write |-> $onehot(scrub_flip))
  else $error("lul_param_store: scrubber write-back changes more than the corrected bit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_read && scrub_single |=>
                   scrub_q.pending || $past(host_hits_read))
  else $error("lul_param_store: corrected word without a write-back");

  // a write-back waits only behind a host write of another word
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_q.pending && !scrub_read |=>
                   !scrub_q.pending || $past(scrub_stall))
  else $error("lul_param_store: scrubber write-back neither done nor dropped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scrub_write && host_commit))
  else $error("lul_param_store: scrubber and host write in the same cycle");

  // the roots are open for every load behind them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((|write_enable) || scrub_read || check_result || (|port_request)) |-> data_wake)
  else $error("lul_param_store: load behind a closed data root");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (check_pass || check_load || scrub_load)
                   |-> copy_wake)
  else $error("lul_param_store: load behind a closed copy root");
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
