// ============================================================================
// lul_regfile.sv : slow-control registers, counters and table access
// ============================================================================

module lul_regfile
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg          = LulCfgBarrel,
    parameter type      reg_req_t    = lul_reg_req_t,
    parameter type      reg_rsp_t    = lul_reg_rsp_t,
    parameter type      param_req_t  = lul_param_req_t,
    parameter type      param_rsp_t  = lul_param_rsp_t,
    parameter type      road_write_t = lul_road_write_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        refresh_i,
    input  reg_req_t                    reg_req_i,
    output reg_rsp_t                    reg_rsp_o,
    output lul_config_t                 config_o,
    output logic                        config_error_o,
    output logic                        reload_o,
    output road_write_t                 road_write_o,
    input  logic                        road_write_ready_i,
    output logic        [RoadWidth-1:0] road_read_index_o,
    // verilator lint_off UNUSEDSIGNAL
    // The road builder checks the entry parity, reads show the fields only.
    input  lul_road_t                   road_read_i,
    // verilator lint_on UNUSEDSIGNAL
    output param_req_t                  param_req_o,
    input  param_rsp_t                  param_rsp_i,
    // verilator lint_off UNUSEDSIGNAL
    // Reload passes and road-entry reads with a parity error are not counted.
    input  lul_status_t                 status_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        alarm_o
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

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Counter slots are address bits [7:1] of page 0x01, one per counter.
  localparam int unsigned Counters = 56;
  localparam int unsigned CounterLate = Layers;
  localparam int unsigned CounterOrder = Layers + 1;
  localparam int unsigned CounterOverflow = Layers + 2;
  localparam int unsigned CounterDiscard = Layers + 3;
  localparam int unsigned CounterFlush = Layers + 4;
  localparam int unsigned CounterFifoEcc = Layers + 5;
  localparam int unsigned CounterFifoCorr = Layers + 6;
  localparam int unsigned CounterLapped = Layers + 7;
  localparam int unsigned CounterCandidates = Layers + 8;
  localparam int unsigned CounterCandOvf = Layers + 9;
  localparam int unsigned CounterEventPar = Layers + 10;
  localparam int unsigned CounterRoadsDone = Layers + 11;
  localparam int unsigned CounterRoadsAbort = Layers + 12;
  localparam int unsigned CounterMismatch = Layers + 13;
  localparam int unsigned CounterParamDbl = Layers + 14;
  localparam int unsigned CounterParamSgl = Layers + 15;
  localparam int unsigned CounterInputErr = Layers + 16;
  localparam int unsigned CounterDecisions = Layers + 17;
  localparam int unsigned CounterCorrFirst = Layers + 18;
  localparam int unsigned CounterCorrSecond = Layers + 19;
  localparam int unsigned CounterDoubleFault = Layers + 20;
  localparam int unsigned CounterScrubCorr = Layers + 21;
  localparam int unsigned CounterScrubDbl = Layers + 22;
  localparam int unsigned CounterConfigPar = Layers + 23;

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

  // The data root opens for a host access and the cycles that finish it, a
  // status change, a registered increment or STATUS bit, and a change of the
  // configuration error. Increments are registered from the status pulses, so
  // the pulse itself opens the root in its cycle and its registered copy in
  // the next. The voted configuration registers have one root per copy,
  // opened by any host access and the refresh.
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

  // Status is registered before the counters, because the event vectors of
  // ingest arrive late in the cycle and the per-cycle sums would not fit.
  // The clear takes the same stage, so it still meets the increments of its
  // own cycle at the counters.
  lul_status_t unit_status_q;
  logic        access_clk;
  logic        counter_clear;
  logic        counter_clear_q;
  logic        config_rise_q;

  // The status gate opens while a pulse comes in or is held, and while a
  // level differs from its register. This covers every change of the status,
  // and an OR of the pulses is shallower than a compare of the whole input,
  // which arrives late.
  // verilator lint_off UNUSEDSIGNAL
  // The levels are picked from the whole status.
  function automatic lul_status_t status_levels(lul_status_t status);
    lul_status_t levels = '0;
    levels.road_error  = status.road_error;
    levels.bank_active = status.bank_active;
    levels.bank_valid  = status.bank_valid;
    levels.checking    = status.checking;
    levels.shadow_held = status.shadow_held;
    return levels;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic status_change;
  logic status_clk;

  assign status_change = (|(status_i ^ status_levels(status_i)))
                      || (|(unit_status_q ^ status_levels(unit_status_q)))
                      || (status_levels(status_i) != status_levels(unit_status_q));

  lul_clock_gate u_clock_gate_status (
      .clk_i        (root_clk),
      .enable_i     (status_change || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (status_clk)
  );

  // The load takes the input whole. A hold multiplexer would keep the same
  // value, because the input differs from the register only while the gate
  // opens, and its select would put the late input on every enable pin.
  always_ff @(posedge status_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_status_q <= '0;
    end else begin
      unit_status_q <= status_i;
    end
  end

  always_ff @(posedge access_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_clear_q <= 1'b0;
    end else if (counter_clear || counter_clear_q) begin
      counter_clear_q <= counter_clear;
    end
  end

  lul_ingest_events_t ingest;
  increment_t         count_increment[Counters];
  count_t             count          [Counters];

  assign ingest = unit_status_q.ingest;

  always_comb begin
    for (int l = 0; l < Layers; l++) begin
      count_increment[l] = increment_t'(ingest.late[l]) + increment_t'(ingest.order[l])
                         + increment_t'(ingest.overflow[l]) + increment_t'(ingest.discard[l])
                         + increment_t'(ingest.flush[l]) + increment_t'(ingest.ecc_error[l]);
    end
    count_increment[CounterLate]        = ones(ingest.late);
    count_increment[CounterOrder]       = ones(ingest.order);
    count_increment[CounterOverflow]    = ones(ingest.overflow);
    count_increment[CounterDiscard]     = ones(ingest.discard);
    count_increment[CounterFlush]       = ones(ingest.flush);
    count_increment[CounterFifoEcc]     = ones(ingest.ecc_error);
    count_increment[CounterFifoCorr]    = ones(ingest.corrected);
    count_increment[CounterLapped]      = increment_t'(ingest.lapped);
    count_increment[CounterCandidates]  = increment_t'(unit_status_q.cand_accepted);
    count_increment[CounterCandOvf]     = increment_t'(unit_status_q.cand_overflow);
    count_increment[CounterEventPar]    = increment_t'(unit_status_q.event_parity);
    count_increment[CounterRoadsDone]   = increment_t'(unit_status_q.road_done);
    count_increment[CounterRoadsAbort]  = increment_t'(unit_status_q.road_aborted);
    count_increment[CounterMismatch]    = increment_t'(unit_status_q.mismatch);
    count_increment[CounterParamDbl]    = increment_t'(unit_status_q.param_double);
    count_increment[CounterParamSgl]    = increment_t'(unit_status_q.param_single);
    count_increment[CounterInputErr]    = increment_t'(unit_status_q.input_error);
    count_increment[CounterDecisions]   = increment_t'(unit_status_q.decision_sent);
    count_increment[CounterCorrFirst]   = increment_t'(unit_status_q.corrected_first);
    count_increment[CounterCorrSecond]  = increment_t'(unit_status_q.corrected_second);
    count_increment[CounterDoubleFault] = increment_t'(unit_status_q.double_fault);
    count_increment[CounterScrubCorr]   = increment_t'(unit_status_q.scrub_corrected);
    count_increment[CounterScrubDbl]    = increment_t'(unit_status_q.scrub_double);
    count_increment[CounterConfigPar]   = increment_t'(config_rise_q);
  end

  // Counters share a gate per source unit, opened by any increment of the
  // group or by the clear. One gate per counter would leave 56 gate cells
  // clocked in idle for counters that rarely move.
  localparam int unsigned GroupIngest = 0;
  localparam int unsigned GroupPool = 1;
  localparam int unsigned GroupEngine = 2;
  localparam int unsigned GroupParam = 3;
  localparam int unsigned GroupOutput = 4;
  localparam int unsigned GroupConfig = 5;
  localparam int unsigned Groups = 6;

  function automatic int unsigned counter_group(int unsigned counter);
    if (counter <= CounterLapped) return GroupIngest;
    if (counter <= CounterEventPar) return GroupPool;
    if (counter == CounterParamDbl || counter == CounterParamSgl) return GroupParam;
    if (counter == CounterScrubCorr || counter == CounterScrubDbl) return GroupParam;
    if (counter == CounterDecisions) return GroupOutput;
    if (counter == CounterConfigPar) return GroupConfig;
    return GroupEngine;
  endfunction

  logic [Groups-1:0] group_active;
  logic [Groups-1:0] group_clk;

  always_comb begin
    group_active = '0;
    for (int i = 0; i < Counters; i++) begin
      if (count_increment[i] != '0) group_active[counter_group(i)] = 1'b1;
    end
  end

  for (genvar g = 0; g < Groups; g++) begin : g_counter_group
    lul_clock_gate u_clock_gate_counter (
        .clk_i        (root_clk),
        .enable_i     (counter_clear_q || group_active[g] || !rst_ni),
        .test_enable_i(1'b0),
        .clk_o        (group_clk[g])
    );
  end

  // A clear wins over an increment in the same cycle.
  for (genvar i = 0; i < Counters; i++) begin : g_counter
    localparam int unsigned Group = counter_group(i);

    count_t count_q;

    always_ff @(posedge group_clk[Group] or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (counter_clear_q) begin
        count_q <= '0;
      end else if (count_increment[i] != '0) begin
        count_q <= saturate(count_q, count_increment[i]);
      end
    end

    assign count[i] = count_q;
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
  index_t        counter_index;

  assign address = reg_req_i.addr;
  assign wdata = reg_req_i.wdata;
  assign request_read = reg_req_i.valid & ~reg_req_i.write;
  assign request_write = reg_req_i.valid & reg_req_i.write;

  assign param_access  = (address[15:9] == PageParam)
                       && (address[ParamAddrWidth-1:0] < ParamAddrWidth'(ParamBytes));
  assign road_access = (address[15:8] == PageRoad);
  assign counter_access = (address[15:8] == PageCounter) && (address[7:1] < 7'(Counters));
  assign counter_index = index_t'(address[7:1]);

  // selected counter, read with constant indices only
  count_t count_selected;

  always_comb begin
    count_selected = '0;
    for (int i = 0; i < Counters; i++) begin
      if (counter_index == index_t'(i)) count_selected = count[i];
    end
  end

  assign road_read_index_o = address[7:2];

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  // ENABLE and THRESHOLD are voted. The other fields are voted together with
  // a parity bit each, which is checked on the voted value.
  typedef struct packed {
    logic       enable;
    logic [7:0] threshold;
  } voted_t;

  typedef struct packed {
    logic [7:0]               alarm_mask;
    logic [CountWidth-1:0]    min_hits;
    logic [CountWidth-1:0]    min_ht;
    logic [2:0]               window;
    logic [CrossingWidth-1:0] orbit_length;
    logic [15:0]              crc_expected;
    logic [7:0]               scrub_interval;
  } guarded_t;

  typedef enum int unsigned {
    FieldAlarmMask,
    FieldMinHits,
    FieldMinHt,
    FieldWindow,
    FieldOrbit,
    FieldCrc,
    FieldScrub,
    Fields
  } field_e;

  typedef logic [Fields-1:0] field_mask_t;

  // The parity sits above the fields, so a field keeps its bit position.
  typedef struct packed {
    field_mask_t parity;
    guarded_t    fields;
  } checked_t;

  localparam voted_t VotedReset = '{enable: 1'b0, threshold: 8'h80};

  localparam guarded_t GuardedReset = '{
      alarm_mask: '0,
      min_hits: CountWidth'(8),
      min_ht: '0,
      window: 3'd1,
      orbit_length: CrossingWidth'(DefaultOrbit),
      crc_expected: '0,
      scrub_interval: 8'd255
  };

  function automatic field_mask_t field_parity(guarded_t g);
    field_mask_t parity;
    parity[FieldAlarmMask] = ^g.alarm_mask;
    parity[FieldMinHits]   = ^g.min_hits;
    parity[FieldMinHt]     = ^g.min_ht;
    parity[FieldWindow]    = ^g.window;
    parity[FieldOrbit]     = ^g.orbit_length;
    parity[FieldCrc]       = ^g.crc_expected;
    parity[FieldScrub]     = ^g.scrub_interval;
    return parity;
  endfunction

  localparam checked_t CheckedReset = '{parity: field_parity(GuardedReset), fields: GuardedReset};

  voted_t      voted_q;
  guarded_t    guarded_q;
  field_mask_t parity_q;

  // ==========================================================================
  // Register access
  // ==========================================================================

  logic        [              7:0] status_q;
  logic        [              7:0] orbit_stage_q;
  logic        [              7:0] crc_stage_q;
  logic        [              7:0] road_base_q;
  logic        [              7:0] road_slope_q;
  logic        [              3:0] road_half_width_q;
  logic        [              7:0] latch_high_q;
  index_t                          latch_index_q;
  logic                            latch_valid_q;
  road_write_t                     road_write_q;

  voted_t                          voted_d;
  logic                            voted_load;
  guarded_t                        guarded_d;
  field_mask_t                     field_load;
  logic                            refuse;
  logic        [              7:0] read_data;
  logic                            reload_request;
  logic                            clear_request;
  logic                            status_write;
  logic                            orbit_stage_load;
  logic                            crc_stage_load;
  logic        [              2:0] road_stage_load;
  logic                            road_commit;
  logic        [CrossingWidth-1:0] orbit_candidate;

  assign orbit_candidate = {wdata[3:0], orbit_stage_q};

  // Every outcome is computed for the addressed byte, and the write strobes
  // are qualified by an accepted write below.
  always_comb begin
    voted_d          = voted_q;
    voted_load       = 1'b0;
    guarded_d        = guarded_q;
    field_load       = '0;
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
          read_data      = {7'b0, voted_q.enable};
          refuse         = wdata[0] & ~unit_status_q.bank_valid;
          voted_d.enable = wdata[0];
          voted_load     = 1'b1;
          reload_request = wdata[1];
          clear_request  = wdata[2];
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
          read_data                  = guarded_q.alarm_mask;
          guarded_d.alarm_mask       = wdata;
          field_load[FieldAlarmMask] = 1'b1;
        end
        AddrThreshold: begin
          read_data         = voted_q.threshold;
          voted_d.threshold = wdata;
          voted_load        = 1'b1;
        end
        AddrMinHits: begin
          read_data                = 8'(guarded_q.min_hits);
          refuse                   = (wdata == '0) || (wdata > 8'(MaxHits));
          guarded_d.min_hits       = CountWidth'(wdata);
          field_load[FieldMinHits] = 1'b1;
        end
        AddrMinHt: begin
          read_data              = 8'(guarded_q.min_ht);
          refuse                 = (wdata > 8'(MaxHits));
          guarded_d.min_ht       = CountWidth'(wdata);
          field_load[FieldMinHt] = 1'b1;
        end
        AddrWindow: begin
          read_data               = 8'(guarded_q.window);
          refuse                  = voted_q.enable || (wdata == '0) || (wdata > 8'(MaxWindow));
          guarded_d.window        = wdata[2:0];
          field_load[FieldWindow] = 1'b1;
        end
        AddrOrbitLo: begin
          read_data        = guarded_q.orbit_length[7:0];
          orbit_stage_load = 1'b1;
        end
        AddrOrbitHi: begin
          read_data              = 8'(guarded_q.orbit_length[CrossingWidth-1:8]);
          refuse                 = voted_q.enable || (orbit_candidate < CrossingWidth'(MinOrbit));
          guarded_d.orbit_length = orbit_candidate;
          field_load[FieldOrbit] = 1'b1;
        end
        AddrCrcLo: begin
          read_data      = guarded_q.crc_expected[7:0];
          crc_stage_load = 1'b1;
        end
        AddrCrcHi: begin
          read_data              = guarded_q.crc_expected[15:8];
          guarded_d.crc_expected = {wdata, crc_stage_q};
          field_load[FieldCrc]   = 1'b1;
        end
        AddrScrub: begin
          read_data                = guarded_q.scrub_interval;
          guarded_d.scrub_interval = wdata;
          field_load[FieldScrub]   = 1'b1;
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

  lul_tmr_reg #(
      .T         (voted_t),
      .ResetValue(VotedReset),
      .CopyClocks(1'b1)
  ) u_voted (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (write_accept & voted_load),
      .refresh_i (refresh_i),
      .d_i       (voted_d),
      .q_o       (voted_q)
  );

  logic     config_load;
  checked_t checked_d;
  checked_t checked_q;

  assign config_load = write_accept && (|field_load);

  // A write stores the parity of its own field only, so the parity error of
  // another field stays until that field is written again.
  assign checked_d = '{
          parity: (parity_q & ~field_load) | (field_parity(guarded_d) & field_load),
          fields: guarded_d
      };

  lul_tmr_reg #(
      .T         (checked_t),
      .ResetValue(CheckedReset),
      .CopyClocks(1'b1)
  ) u_guarded (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (config_load),
      .refresh_i (refresh_i),
      .d_i       (checked_d),
      .q_o       (checked_q)
  );

  assign guarded_q = checked_q.fields;
  assign parity_q  = checked_q.parity;

  always_comb begin
    config_o                = '0;
    config_o.enable         = voted_q.enable;
    config_o.threshold      = voted_q.threshold;
    config_o.alarm_mask     = guarded_q.alarm_mask;
    config_o.min_hits       = guarded_q.min_hits;
    config_o.min_ht         = guarded_q.min_ht;
    config_o.window         = guarded_q.window;
    config_o.orbit_length   = guarded_q.orbit_length;
    config_o.crc_expected   = guarded_q.crc_expected;
    config_o.scrub_interval = guarded_q.scrub_interval;
  end

  // staged bytes
  logic stage_clk;

  lul_clock_gate u_clock_gate_stage (
      .clk_i        (root_clk),
      .enable_i     ((write_accept && (orbit_stage_load || crc_stage_load || (|road_stage_load)))
                     || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (stage_clk)
  );

  always_ff @(posedge stage_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      orbit_stage_q <= GuardedReset.orbit_length[7:0];
    end else if (write_accept && orbit_stage_load) begin
      orbit_stage_q <= wdata;
    end
  end

  always_ff @(posedge stage_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_stage_q <= GuardedReset.crc_expected[7:0];
    end else if (write_accept && crc_stage_load) begin
      crc_stage_q <= wdata;
    end
  end

  logic reload_q;

  always_ff @(posedge access_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q <= 1'b0;
    end else if (reload_q || (write_accept && reload_request)) begin
      reload_q <= write_accept & reload_request;
    end
  end

  assign reload_o = reload_q;

  // ==========================================================================
  // Configuration error
  // ==========================================================================

  // The road builder's level enters unregistered, so a failing road entry
  // reaches the decision words one cycle after the road builder flags it.
  field_mask_t parity_fail;
  logic        config_error_d;
  logic        config_error_q;
  logic        error_clk;

  assign parity_fail    = field_parity(guarded_q) ^ parity_q;
  assign config_error_d = (|parity_fail) | status_i.road_error;

  always_ff @(posedge error_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      config_error_q <= 1'b0;
      config_rise_q  <= 1'b0;
    end else if (config_error_d != config_error_q || config_rise_q) begin
      config_error_q <= config_error_d;
      config_rise_q  <= config_error_d & ~config_error_q;
    end
  end

  assign config_error_o = config_error_q;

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
    config_rise_q,
    unit_status_q.input_error,
    unit_status_q.uncorrectable,
    unit_status_q.param_double | unit_status_q.scrub_double,
    unit_status_q.write_refused,
    unit_status_q.reload_failed
  };

  assign status_clear = (write_accept && status_write) ? wdata : '0;

  // The error flag and STATUS share one gate.
  lul_clock_gate u_clock_gate_error (
      .clk_i        (root_clk),
      .enable_i     ((config_error_d != config_error_q) || config_rise_q || (|status_set)
                     || (|status_clear) || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (error_clk)
  );

  // A bit set in the cycle it is written as one stays set.
  always_ff @(posedge error_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if ((|status_set) || (|status_clear)) begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  // A mask that fails its parity is replaced by zero, so that an upset of the
  // mask cannot hide the configuration error it raises itself.
  logic [7:0] alarm_mask;

  assign alarm_mask = parity_fail[FieldAlarmMask] ? '0 : guarded_q.alarm_mask;
  assign alarm_o    = |(status_q & ~alarm_mask);

  // ==========================================================================
  // Counter high-byte latch
  // ==========================================================================

  logic latch_load;
  logic latch_take;

  assign latch_load = request_read & counter_access & ~address[0];
  assign latch_take = request_read & counter_access & address[0] & latch_valid_q
                    & (latch_index_q == counter_index);

  always_ff @(posedge access_clk or negedge rst_ni) begin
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

  always_ff @(posedge stage_clk or negedge rst_ni) begin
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
  always_ff @(posedge access_clk or negedge rst_ni) begin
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

  param_req_t param_req_q;
  logic       param_wait_q;
  logic       param_start;

  assign param_start = reg_req_i.valid & param_access;

  always_ff @(posedge access_clk or negedge rst_ni) begin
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

  always_ff @(posedge access_clk or negedge rst_ni) begin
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

  reg_rsp_t reg_rsp_q;
  logic     local_done;
  logic     param_done;

  assign local_done = reg_req_i.valid & ~param_access;
  assign param_done = param_wait_q & param_rsp_i.valid;

  always_ff @(posedge access_clk or negedge rst_ni) begin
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

  // Access registers load only during a request or in the cycles that finish
  // it, and a pending road write keeps the gate open until it is taken.
  lul_clock_gate u_clock_gate_access (
      .clk_i        (root_clk),
      .enable_i     (reg_req_i.valid || reg_rsp_q.valid || param_req_q.valid || param_rsp_i.valid
                     || road_write_q.valid || reload_q || counter_clear_q || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (access_clk)
  );

  // ==========================================================================
  // Wake terms
  // ==========================================================================

  // Every write strobe is qualified by the request, and a STATUS clear with it.
  // The registered increments and STATUS bits come from held pulses and the
  // rise of the configuration error.
  assign data_wake = status_change || (config_error_d != config_error_q) || config_rise_q
                  || reg_req_i.valid || reg_rsp_q.valid || param_req_q.valid || param_rsp_i.valid
                  || road_write_q.valid || reload_q || counter_clear_q || !rst_ni;

  assign copy_wake = reg_req_i.valid || refresh_i || !rst_ni;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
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

  // configuration error: raised by any failing field or road entry, counted at each rise
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((|parity_fail) || status_i.road_error) |=> config_error_o)
  else $error("lul_regfile: configuration error not raised");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(config_error_o) |-> config_rise_q)
  else $error("lul_regfile: rise of the configuration error not counted");

  // a field written whole has a good parity
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_accept && (|field_load) |=>
                   ((parity_fail & $past(field_load)) == '0))
  else $error("lul_regfile: written field fails its parity");

  // window and orbit length never change while enabled
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_accept
                   && (field_load[FieldWindow] || field_load[FieldOrbit]) |-> !voted_q.enable)
  else $error("lul_regfile: window or orbit length changed while enabled");

  // the roots are open for every load behind them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_accept || (|status_clear) || counter_clear
                    || (status_i != unit_status_q) || (|group_active) || (|status_set)) |-> data_wake)
  else $error("lul_regfile: load behind a closed data root");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_accept && voted_load) || config_load
                   |-> copy_wake)
  else $error("lul_regfile: load behind a closed copy root");
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
