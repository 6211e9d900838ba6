// ============================================================================
// lul_regfile.sv : slow-control registers, counters and table access
// ============================================================================

module lul_regfile
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg = LulCfgBarrel
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  lul_reg_req_t                    reg_req_i,
    output lul_reg_rsp_t                    reg_rsp_o,
    output lul_config_t                     config_o,
    output logic                            reload_o,
    output lul_road_write_t                 road_write_o,
    input  logic                            road_write_ready_i,
    output logic            [RoadWidth-1:0] road_read_index_o,
    // verilator lint_off UNUSEDSIGNAL
    // The road builder checks the entry parity, reads show the fields only.
    input  lul_road_t                       road_read_i,
    // verilator lint_on UNUSEDSIGNAL
    output lul_param_req_t                  param_req_o,
    input  lul_param_rsp_t                  param_rsp_i,
    // verilator lint_off UNUSEDSIGNAL
    // Corrected FIFO entries and reload_done are not counted.
    input  lul_status_t                     status_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            alarm_o
);

  // ==========================================================================
  // Address map
  // ==========================================================================

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0001;
  localparam logic [15:0] AddrBuild = 16'h0002;
  localparam logic [15:0] AddrControl = 16'h0004;
  localparam logic [15:0] AddrStatus = 16'h0005;
  localparam logic [15:0] AddrBank = 16'h0006;
  localparam logic [15:0] AddrAlarmMask = 16'h0007;
  localparam logic [15:0] AddrThreshold = 16'h0008;
  localparam logic [15:0] AddrMinHits = 16'h0009;
  localparam logic [15:0] AddrMinHt = 16'h000A;
  localparam logic [15:0] AddrWindow = 16'h000B;
  localparam logic [15:0] AddrOrbitLo = 16'h000C;
  localparam logic [15:0] AddrOrbitHi = 16'h000D;
  localparam logic [15:0] AddrCrcLo = 16'h000E;
  localparam logic [15:0] AddrCrcHi = 16'h000F;
  localparam logic [15:0] AddrScrub = 16'h0010;

  localparam logic [7:0] PageCounter = 8'h01;
  localparam logic [7:0] PageRoad = 8'h04;
  localparam logic [6:0] PageParam = 7'h04;  // 0x0800 to 0x09FF

  localparam logic [7:0] IdValue = 8'h4C;
  localparam logic [7:0] VersionValue = 8'h01;

  localparam int unsigned MaxHits = 32;
  localparam int unsigned MaxWindow = 7;
  localparam int unsigned MinOrbit = 16;

  localparam lul_config_t ConfigReset = '{
      enable: 1'b0,
      threshold: 8'h80,
      min_hits: CountWidth'(8),
      min_ht: '0,
      window: 3'd1,
      orbit_length: CrossingWidth'(DefaultOrbit),
      crc_expected: '0,
      alarm_mask: '0,
      scrub_interval: 8'd16
  };

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Counter slots are address bits [7:1] of page 0x01. Slots 38 and 39 are
  // not mapped, so the engine counters sit two places lower in the array.
  localparam int unsigned Counters = 51;
  localparam int unsigned CounterLate = Layers;
  localparam int unsigned CounterOrder = Layers + 1;
  localparam int unsigned CounterOverflow = Layers + 2;
  localparam int unsigned CounterDiscard = Layers + 3;
  localparam int unsigned CounterFlush = Layers + 4;
  localparam int unsigned CounterFifoEcc = Layers + 5;
  localparam int unsigned CounterCandidates = Layers + 6;
  localparam int unsigned CounterCandOvf = Layers + 7;
  localparam int unsigned CounterEventPar = Layers + 8;
  localparam int unsigned CounterRoadsDone = Layers + 9;
  localparam int unsigned CounterRoadsAbort = Layers + 10;
  localparam int unsigned CounterMismatch = Layers + 11;
  localparam int unsigned CounterParamDbl = Layers + 12;
  localparam int unsigned CounterParamSgl = Layers + 13;
  localparam int unsigned CounterInputErr = Layers + 14;
  localparam int unsigned CounterDecisions = Layers + 15;
  localparam int unsigned CounterCorrFirst = Layers + 16;
  localparam int unsigned CounterCorrSecond = Layers + 17;
  localparam int unsigned CounterDoubleFault = Layers + 18;
  localparam int unsigned SlotGapStart = 38;
  localparam int unsigned SlotGapEnd = 40;
  localparam int unsigned SlotEnd = Counters + 2;

  localparam int unsigned CountBits = 16;
  localparam int unsigned IncrementBits = $clog2(Layers + 1);
  localparam int unsigned IndexBits = $clog2(Counters);

  typedef logic [CountBits-1:0] count_t;
  typedef logic [IncrementBits-1:0] increment_t;
  typedef logic [IndexBits-1:0] index_t;

  function automatic increment_t ones(logic [Layers-1:0] bits);
    increment_t total = '0;
    for (int i = 0; i < Layers; i++) begin
      total += increment_t'(bits[i]);
    end
    return total;
  endfunction

  function automatic count_t saturate(count_t count, increment_t increment);
    logic [CountBits:0] sum = {1'b0, count} + (CountBits + 1)'(increment);
    return sum[CountBits] ? '1 : sum[CountBits-1:0];
  endfunction

  // Status is registered before the counters, because the event vectors of
  // ingest arrive late in the cycle and the per-cycle sums would not fit.
  // The clear takes the same stage, so it still meets the increments of its
  // own cycle at the counters.
  lul_status_t unit_status_q;
  logic        counter_clear;
  logic        counter_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_status_q <= '0;
    end else if (status_i != unit_status_q) begin
      unit_status_q <= status_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_clear_q <= 1'b0;
    end else if (counter_clear || counter_clear_q) begin
      counter_clear_q <= counter_clear;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Corrected FIFO entries are not counted.
  lul_ingest_events_t ingest;
  // verilator lint_on UNUSEDSIGNAL
  increment_t         count_increment[Counters];
  count_t             count_q        [Counters];

  assign ingest = unit_status_q.ingest;

  always_comb begin
    for (int l = 0; l < Layers; l++) begin
      count_increment[l] = increment_t'(ingest.late[l]) + increment_t'(ingest.order[l])
                         + increment_t'(ingest.overflow[l]) + increment_t'(ingest.discard[l])
                         + increment_t'(ingest.flush[l]) + increment_t'(ingest.ecc_error[l]);
    end
    count_increment[CounterLate]       = ones(ingest.late);
    count_increment[CounterOrder]      = ones(ingest.order);
    count_increment[CounterOverflow]   = ones(ingest.overflow);
    count_increment[CounterDiscard]    = ones(ingest.discard);
    count_increment[CounterFlush]      = ones(ingest.flush);
    count_increment[CounterFifoEcc]    = ones(ingest.ecc_error);
    count_increment[CounterCandidates] = increment_t'(unit_status_q.cand_accepted);
    count_increment[CounterCandOvf]    = increment_t'(unit_status_q.cand_overflow);
    count_increment[CounterEventPar]   = increment_t'(unit_status_q.event_parity);
    count_increment[CounterRoadsDone]  = increment_t'(unit_status_q.road_done);
    count_increment[CounterRoadsAbort] = increment_t'(unit_status_q.road_aborted);
    count_increment[CounterMismatch]   = increment_t'(unit_status_q.mismatch);
    count_increment[CounterParamDbl]   = increment_t'(unit_status_q.param_double);
    count_increment[CounterParamSgl]   = increment_t'(unit_status_q.param_single);
    count_increment[CounterInputErr]   = increment_t'(unit_status_q.input_error);
    count_increment[CounterDecisions]  = increment_t'(unit_status_q.decision_sent);
    count_increment[CounterCorrFirst]  = increment_t'(unit_status_q.corrected_first);
    count_increment[CounterCorrSecond] = increment_t'(unit_status_q.corrected_second);
    count_increment[CounterDoubleFault] = increment_t'(unit_status_q.double_fault);
  end

  // A clear wins over an increment in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Counters; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Counters; i++) begin
        if (counter_clear_q) begin
          count_q[i] <= '0;
        end else if (count_increment[i] != '0) begin
          count_q[i] <= saturate(count_q[i], count_increment[i]);
        end
      end
    end
  end

  // ==========================================================================
  // Address decode
  // ==========================================================================

  logic   [15:0] address;
  logic   [ 7:0] wdata;
  logic          request_read;
  logic          request_write;
  logic          param_access;
  logic          road_access;
  logic          counter_access;
  logic   [ 6:0] counter_slot;
  index_t        counter_index;

  assign address = reg_req_i.addr;
  assign wdata = reg_req_i.wdata;
  assign request_read = reg_req_i.valid & ~reg_req_i.write;
  assign request_write = reg_req_i.valid & reg_req_i.write;

  assign param_access  = (address[15:9] == PageParam)
                       && (address[ParamAddrWidth-1:0] < ParamAddrWidth'(ParamBytes));
  assign road_access = (address[15:8] == PageRoad);
  assign counter_slot = address[7:1];
  assign counter_access = (address[15:8] == PageCounter) && (counter_slot < 7'(SlotEnd))
                        && !((counter_slot >= 7'(SlotGapStart)) && (counter_slot < 7'(SlotGapEnd)));
  assign counter_index = (counter_slot < 7'(SlotGapEnd)) ? index_t'(counter_slot)
                                                          : index_t'(counter_slot - 7'd2);

  // selected counter, read with constant indices only
  count_t count_selected;

  always_comb begin
    count_selected = '0;
    for (int i = 0; i < Counters; i++) begin
      if (counter_index == index_t'(i)) count_selected = count_q[i];
    end
  end

  assign road_read_index_o = address[7:2];

  // ==========================================================================
  // Register access
  // ==========================================================================

  lul_config_t                         config_q;
  logic                                config_parity_q;
  logic            [              7:0] status_q;
  logic            [              7:0] orbit_stage_q;
  logic            [              7:0] crc_stage_q;
  logic            [              7:0] road_base_q;
  logic            [              7:0] road_slope_q;
  logic            [              3:0] road_half_width_q;
  logic            [              7:0] latch_high_q;
  index_t                              latch_index_q;
  logic                                latch_valid_q;
  lul_road_write_t                     road_write_q;

  lul_config_t                         config_d;
  logic                                config_load;
  logic                                refuse;
  logic            [              7:0] read_data;
  logic                                reload_request;
  logic                                clear_request;
  logic                                status_write;
  logic                                orbit_stage_load;
  logic                                crc_stage_load;
  logic            [              2:0] road_stage_load;
  logic                                road_commit;
  logic            [CrossingWidth-1:0] orbit_candidate;

  assign orbit_candidate = {wdata[3:0], orbit_stage_q};

  // Every outcome is computed for the addressed byte, and the write strobes
  // are qualified by an accepted write below.
  always_comb begin
    config_d         = config_q;
    config_load      = 1'b0;
    refuse           = 1'b0;
    read_data        = '0;
    reload_request   = 1'b0;
    clear_request    = 1'b0;
    status_write     = 1'b0;
    orbit_stage_load = 1'b0;
    crc_stage_load   = 1'b0;
    road_stage_load  = '0;
    road_commit      = 1'b0;

    if (param_access) begin
      // answered by the parameter store
    end else if (counter_access) begin
      refuse = 1'b1;
      if (!address[0]) begin
        read_data = count_selected[7:0];
      end else if (latch_valid_q && (latch_index_q == counter_index)) begin
        read_data = latch_high_q;
      end else begin
        read_data = count_selected[15:8];
      end
    end else if (road_access) begin
      unique case (address[1:0])
        2'd0: begin
          read_data          = road_read_i.base;
          road_stage_load[0] = 1'b1;
        end
        2'd1: begin
          read_data          = road_read_i.slope;
          road_stage_load[1] = 1'b1;
        end
        2'd2: begin
          read_data          = {4'b0, road_read_i.half_width};
          road_stage_load[2] = 1'b1;
        end
        default: begin
          read_data   = {7'b0, road_read_i.enable};
          refuse      = road_write_q.valid;
          road_commit = 1'b1;
        end
      endcase
    end else begin
      unique case (address)
        AddrId: begin
          read_data = IdValue;
          refuse    = 1'b1;
        end
        AddrVersion: begin
          read_data = VersionValue;
          refuse    = 1'b1;
        end
        AddrBuild: begin
          read_data = 8'(Cfg.copies);
          refuse    = 1'b1;
        end
        AddrControl: begin
          read_data       = {7'b0, config_q.enable};
          refuse          = wdata[0] & ~unit_status_q.bank_valid;
          config_d.enable = wdata[0];
          config_load     = 1'b1;
          reload_request  = wdata[1];
          clear_request   = wdata[2];
        end
        AddrStatus: begin
          read_data    = status_q;
          status_write = 1'b1;
        end
        AddrBank: begin
          read_data = {
            4'b0, unit_status_q.shadow_held, unit_status_q.checking, unit_status_q.bank_valid, unit_status_q.bank_active
          };
          refuse = 1'b1;
        end
        AddrAlarmMask: begin
          read_data           = config_q.alarm_mask;
          config_d.alarm_mask = wdata;
          config_load         = 1'b1;
        end
        AddrThreshold: begin
          read_data          = config_q.threshold;
          config_d.threshold = wdata;
          config_load        = 1'b1;
        end
        AddrMinHits: begin
          read_data         = 8'(config_q.min_hits);
          refuse            = (wdata == '0) || (wdata > 8'(MaxHits));
          config_d.min_hits = CountWidth'(wdata);
          config_load       = 1'b1;
        end
        AddrMinHt: begin
          read_data       = 8'(config_q.min_ht);
          refuse          = (wdata > 8'(MaxHits));
          config_d.min_ht = CountWidth'(wdata);
          config_load     = 1'b1;
        end
        AddrWindow: begin
          read_data       = 8'(config_q.window);
          refuse          = config_q.enable || (wdata == '0) || (wdata > 8'(MaxWindow));
          config_d.window = wdata[2:0];
          config_load     = 1'b1;
        end
        AddrOrbitLo: begin
          read_data        = config_q.orbit_length[7:0];
          orbit_stage_load = 1'b1;
        end
        AddrOrbitHi: begin
          read_data             = 8'(config_q.orbit_length[CrossingWidth-1:8]);
          refuse                = config_q.enable || (orbit_candidate < CrossingWidth'(MinOrbit));
          config_d.orbit_length = orbit_candidate;
          config_load           = 1'b1;
        end
        AddrCrcLo: begin
          read_data      = config_q.crc_expected[7:0];
          crc_stage_load = 1'b1;
        end
        AddrCrcHi: begin
          read_data             = config_q.crc_expected[15:8];
          config_d.crc_expected = {wdata, crc_stage_q};
          config_load           = 1'b1;
        end
        AddrScrub: begin
          read_data               = config_q.scrub_interval;
          config_d.scrub_interval = wdata;
          config_load             = 1'b1;
        end
        default: begin
          refuse = 1'b1;
        end
      endcase
    end
  end

  logic write_accept;

  assign write_accept  = request_write & ~param_access & ~refuse;
  assign counter_clear = write_accept & clear_request;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // An even parity bit over the committed configuration catches an upset in
  // these registers, reported as a configuration error in STATUS.
  logic config_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q        <= ConfigReset;
      config_parity_q <= ^ConfigReset;
    end else if (write_accept && config_load) begin
      config_q        <= config_d;
      config_parity_q <= ^config_d;
    end
  end

  assign config_error = ^{config_q, config_parity_q};
  assign config_o     = config_q;

  // staged low bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orbit_stage_q <= ConfigReset.orbit_length[7:0];
    end else if (write_accept && orbit_stage_load) begin
      orbit_stage_q <= wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_stage_q <= ConfigReset.crc_expected[7:0];
    end else if (write_accept && crc_stage_load) begin
      crc_stage_q <= wdata;
    end
  end

  logic reload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q <= 1'b0;
    end else if (reload_q || (write_accept && reload_request)) begin
      reload_q <= write_accept & reload_request;
    end
  end

  assign reload_o = reload_q;

  // ==========================================================================
  // Status and alarm
  // ==========================================================================

  logic [7:0] status_set;
  logic [7:0] status_clear;
  logic       hit_dropped;

  assign hit_dropped = |{ingest.late, ingest.order, ingest.overflow, ingest.discard, ingest.flush,
                         ingest.ecc_error};

  assign status_set = {
    hit_dropped,
    unit_status_q.cand_overflow,
    unit_status_q.road_parity | config_error,
    unit_status_q.input_error,
    unit_status_q.uncorrectable,
    unit_status_q.param_double,
    unit_status_q.write_refused,
    unit_status_q.reload_failed
  };

  assign status_clear = (write_accept && status_write) ? wdata : '0;

  // A bit set in the cycle it is written as one stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if ((|status_set) || (|status_clear)) begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  assign alarm_o = |(status_q & ~config_q.alarm_mask);

  // ==========================================================================
  // Counter high-byte latch
  // ==========================================================================

  logic latch_load;
  logic latch_take;

  assign latch_load = request_read & counter_access & ~address[0];
  assign latch_take = request_read & counter_access & address[0] & latch_valid_q
                    & (latch_index_q == counter_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_valid_q <= 1'b0;
      latch_index_q <= '0;
      latch_high_q  <= '0;
    end else if (latch_load) begin
      latch_valid_q <= 1'b1;
      latch_index_q <= counter_index;
      latch_high_q  <= count_selected[15:8];
    end else if (latch_take) begin
      latch_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Road table staging
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      road_base_q       <= '0;
      road_slope_q      <= '0;
      road_half_width_q <= '0;
    end else if (write_accept && (|road_stage_load)) begin
      if (road_stage_load[0]) road_base_q <= wdata;
      if (road_stage_load[1]) road_slope_q <= wdata;
      if (road_stage_load[2]) road_half_width_q <= wdata[3:0];
    end
  end

  lul_road_t road_entry;

  always_comb begin
    road_entry            = '0;
    road_entry.enable     = wdata[0];
    road_entry.half_width = road_half_width_q;
    road_entry.slope      = road_slope_q;
    road_entry.base       = road_base_q;
    road_entry.parity     = ^road_entry;
  end

  // The entry is held until the road builder takes it between scans. A second
  // commit before that is refused.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      road_write_q <= '0;
    end else if (write_accept && road_commit) begin
      road_write_q.valid <= 1'b1;
      road_write_q.index <= address[7:2];
      road_write_q.entry <= road_entry;
    end else if (road_write_q.valid && road_write_ready_i) begin
      road_write_q.valid <= 1'b0;
    end
  end

  assign road_write_o = road_write_q;

  // ==========================================================================
  // Parameter window
  // ==========================================================================

  lul_param_req_t param_req_q;
  logic           param_wait_q;
  logic           param_start;

  assign param_start = reg_req_i.valid & param_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_req_q <= '0;
    end else if (param_start) begin
      param_req_q.valid <= 1'b1;
      param_req_q.write <= reg_req_i.write;
      param_req_q.addr  <= address[ParamAddrWidth-1:0];
      param_req_q.wdata <= wdata;
    end else if (param_req_q.valid) begin
      param_req_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_wait_q <= 1'b0;
    end else if (param_start || param_rsp_i.valid) begin
      param_wait_q <= param_start;
    end
  end

  assign param_req_o = param_req_q;

  // ==========================================================================
  // Response
  // ==========================================================================

  lul_reg_rsp_t reg_rsp_q;
  logic         local_done;
  logic         param_done;

  assign local_done = reg_req_i.valid & ~param_access;
  assign param_done = param_wait_q & param_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_q <= '0;
    end else if (local_done) begin
      reg_rsp_q.valid <= 1'b1;
      reg_rsp_q.error <= reg_req_i.write & refuse;
      reg_rsp_q.rdata <= reg_req_i.write ? '0 : read_data;
    end else if (param_done) begin
      reg_rsp_q.valid <= 1'b1;
      reg_rsp_q.error <= param_rsp_i.refused;
      reg_rsp_q.rdata <= param_rsp_i.rdata;
    end else if (reg_rsp_q.valid) begin
      reg_rsp_q.valid <= 1'b0;
    end
  end

  assign reg_rsp_o = reg_rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_i.valid |-> !param_wait_q)
  else $error("lul_regfile: request while a parameter access is pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni) param_rsp_i.valid |-> param_wait_q)
  else $error("lul_regfile: parameter response without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_i.valid |-> ##[1:8] reg_rsp_o.valid)
  else $error("lul_regfile: no response within 8 cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) road_write_q.valid && !road_write_ready_i
                   |=> road_write_q.valid && $stable(
      road_write_q
  ))
  else $error("lul_regfile: road write changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(^road_write_q.entry))
  else $error("lul_regfile: road entry with odd parity");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
