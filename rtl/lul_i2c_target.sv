// ============================================================================
// lul_i2c_target.sv : I2C target with 16-bit register pointer
// ============================================================================

module lul_i2c_target
  import lul_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the build configuration, this one needs none of it.
    parameter lul_cfg_t Cfg       = LulCfgBarrel,
    // verilator lint_on UNUSEDPARAM
    parameter type      reg_req_t = lul_reg_req_t,
    parameter type      reg_rsp_t = lul_reg_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       scl_i,
    input  logic       sda_i,
    output logic       sda_oe_o,
    input  logic [2:0] address_sel_i,
    output reg_req_t   reg_req_o,
    input  reg_rsp_t   reg_rsp_i
);

  localparam int unsigned FilterCycles = 4;
  localparam int unsigned ConditionCycles = 24;  // 300 ns
  localparam int unsigned HoldCycles = 8;
  localparam logic [3:0] AddressHigh = 4'b1010;

  localparam int unsigned FilterBits = $clog2(FilterCycles);
  localparam int unsigned ConditionBits = $clog2(ConditionCycles);
  localparam int unsigned HoldBits = $clog2(HoldCycles);

  localparam int unsigned LineScl = 1;
  localparam int unsigned LineSda = 0;

  typedef enum logic [2:0] {
    StateIdle,     // not addressed, waits for START
    StateAddress,  // receives the address byte
    StateWrite,    // receives a pointer or data byte
    StateAck,      // own ACK or NACK bit after a received byte
    StateRead,     // sends a data byte
    StateReadAck   // controller's ACK or NACK after a sent byte
  } state_e;

  typedef enum logic [1:0] {
    PhasePointerHigh,
    PhasePointerLow,
    PhaseData
  } phase_e;

  // ==========================================================================
  // Line conditioning
  // ==========================================================================

  logic [1:0] line_sync;

  lul_sync #(
      .Width     (2),
      .ResetValue(2'b11)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({scl_i, sda_i}),
      .q_o   (line_sync)
  );

  // A new level is taken after it was seen in FilterCycles consecutive cycles.
  logic [1:0]                 line_q;
  logic [1:0][FilterBits-1:0] stable_count_q;

  for (genvar i = 0; i < 2; i++) begin : g_filter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q[i]         <= 1'b1;
        stable_count_q[i] <= '0;
      end else if (line_sync[i] == line_q[i]) begin
        if (stable_count_q[i] != '0) stable_count_q[i] <= '0;
      end else if (stable_count_q[i] == FilterBits'(FilterCycles - 1)) begin
        line_q[i]         <= line_sync[i];
        stable_count_q[i] <= '0;
      end else begin
        stable_count_q[i] <= stable_count_q[i] + 1'b1;
      end
    end
  end

  logic scl;
  logic sda;
  logic scl_prev_q;
  logic sda_prev_q;

  assign scl = line_q[LineScl];
  assign sda = line_q[LineSda];

  // ==========================================================================
  // Root gate
  // ==========================================================================

  // Only the synchronizer and the filters run on the free clock. The root
  // opens for a filtered edge, a condition being timed, a register access and
  // a pending SDA change, which covers every enable behind it.
  logic bus_wake;
  logic root_clk;

  lul_clock_gate u_root_gate (
      .clk_i        (clk_i),
      .enable_i     (bus_wake),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
  );

  always_ff @(posedge root_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scl_prev_q <= 1'b1;
      sda_prev_q <= 1'b1;
    end else if ((scl_prev_q != scl) || (sda_prev_q != sda)) begin
      scl_prev_q <= scl;
      sda_prev_q <= sda;
    end
  end

  logic scl_rise;
  logic scl_fall;
  logic scl_high;
  logic sda_edge;

  assign scl_rise = scl & ~scl_prev_q;
  assign scl_fall = ~scl & scl_prev_q;
  assign scl_high = scl & scl_prev_q;
  assign sda_edge = sda ^ sda_prev_q;

  // An SDA edge with SCL high is taken as START or STOP only if SCL is still
  // high ConditionCycles later. This is the internal SDA hold time that
  // bridges a slow falling SCL edge, so a data change that reaches the target
  // before SCL is seen low is not mistaken for a condition.
  logic                     condition_pending_q;
  logic                     condition_stop_q;
  logic [ConditionBits-1:0] condition_count_q;
  logic                     condition_done;
  logic                     start_cond;
  logic                     stop_cond;

  assign condition_done = condition_pending_q && scl
                       && (condition_count_q == ConditionBits'(ConditionCycles - 1));

  always_ff @(posedge root_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      condition_pending_q <= 1'b0;
      condition_stop_q    <= 1'b0;
      condition_count_q   <= '0;
    end else if (scl_high && sda_edge) begin
      condition_pending_q <= 1'b1;
      condition_stop_q    <= sda;
      condition_count_q   <= '0;
    end else if (condition_pending_q) begin
      if (!scl || condition_done) begin
        condition_pending_q <= 1'b0;
      end else begin
        condition_count_q <= condition_count_q + 1'b1;
      end
    end
  end

  assign start_cond = condition_done & ~condition_stop_q;
  assign stop_cond  = condition_done & condition_stop_q;

  // ==========================================================================
  // Byte engine
  // ==========================================================================

  state_e              state_q;
  phase_e              phase_q;
  logic         [ 3:0] bit_q;
  logic         [ 7:0] shift_q;
  logic                read_q;
  logic                acknowledge_q;
  logic                controller_ack_q;
  logic         [15:0] pointer_q;
  logic         [ 7:0] pointer_high_q;
  logic         [ 7:0] transmit_q;
  logic                wait_q;
  reg_req_t            reg_req_q;

  logic                byte_done;
  logic                address_match;
  logic                engine_clk;

  assign byte_done     = scl_fall && (bit_q == 4'd8);
  assign address_match = (shift_q[7:1] == {AddressHigh, address_sel_i});

  // Between SCL edges the engine waits only for the register file, so its gate
  // opens on a condition, an edge, a request or a response.
  lul_clock_gate u_clock_gate_engine (
      .clk_i        (root_clk),
      .enable_i     (start_cond || stop_cond || scl_rise || scl_fall || reg_req_q.valid
                     || reg_rsp_i.valid || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (engine_clk)
  );

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StateIdle;
      phase_q          <= PhasePointerHigh;
      bit_q            <= '0;
      shift_q          <= '0;
      read_q           <= 1'b0;
      acknowledge_q    <= 1'b0;
      controller_ack_q <= 1'b1;
      pointer_q        <= '0;
      pointer_high_q   <= '0;
      reg_req_q        <= '0;
    end else begin
      if (reg_req_q.valid) reg_req_q.valid <= 1'b0;

      if (start_cond) begin
        state_q <= StateAddress;
        phase_q <= PhasePointerHigh;
        bit_q   <= '0;
      end else if (stop_cond) begin
        state_q <= StateIdle;
        bit_q   <= '0;
      end else begin
        unique case (state_q)
          StateAddress, StateWrite: begin
            if (scl_rise && (bit_q != 4'd8)) begin
              shift_q <= {shift_q[6:0], sda};
              bit_q   <= bit_q + 1'b1;
            end else if (byte_done) begin
              bit_q <= '0;
              if (state_q == StateAddress) begin
                state_q       <= address_match ? StateAck : StateIdle;
                read_q        <= shift_q[0];
                acknowledge_q <= 1'b1;
              end else begin
                state_q <= StateAck;
                unique case (phase_q)
                  PhasePointerHigh: begin
                    pointer_high_q <= shift_q;
                    acknowledge_q  <= 1'b1;
                    phase_q        <= PhasePointerLow;
                  end
                  PhasePointerLow: begin
                    pointer_q     <= {pointer_high_q, shift_q};
                    acknowledge_q <= 1'b1;
                    phase_q       <= PhaseData;
                  end
                  default: begin
                    reg_req_q <= '{valid: 1'b1, write: 1'b1, addr: pointer_q, wdata: shift_q};
                    pointer_q <= pointer_q + 1'b1;
                  end
                endcase
              end
            end
          end

          StateAck: begin
            if (scl_fall) begin
              if (read_q) begin
                state_q   <= StateRead;
                reg_req_q <= '{valid: 1'b1, write: 1'b0, addr: pointer_q, wdata: '0};
                pointer_q <= pointer_q + 1'b1;
              end else begin
                state_q <= StateWrite;
              end
            end
          end

          StateRead: begin
            if (scl_fall) begin
              bit_q <= bit_q + 1'b1;
              if (bit_q == 4'd7) state_q <= StateReadAck;
            end
          end

          StateReadAck: begin
            if (scl_rise) begin
              controller_ack_q <= sda;
            end else if (scl_fall) begin
              bit_q <= '0;
              if (!controller_ack_q) begin
                state_q   <= StateRead;
                reg_req_q <= '{valid: 1'b1, write: 1'b0, addr: pointer_q, wdata: '0};
                pointer_q <= pointer_q + 1'b1;
              end else begin
                state_q <= StateIdle;
              end
            end
          end

          default: ;
        endcase
      end

      // write answer, NACK for a refused byte
      if (reg_rsp_i.valid && wait_q && !read_q) acknowledge_q <= ~reg_rsp_i.error;
    end
  end

  // read data from the register file
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      transmit_q <= '0;
    end else if (reg_rsp_i.valid && wait_q && read_q) begin
      transmit_q <= reg_rsp_i.rdata;
    end
  end

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
    end else if (reg_req_q.valid || reg_rsp_i.valid) begin
      wait_q <= reg_req_q.valid;
    end
  end

  assign reg_req_o = reg_req_q;

  // ==========================================================================
  // SDA driver
  // ==========================================================================

  // SDA changes only in the low phase of SCL, HoldCycles after the filtered
  // falling edge, and not before the register file has answered.
  logic                drive_pending_q;
  logic [HoldBits-1:0] hold_q;
  logic                oe_q;
  logic                oe_next;
  logic                hold_done;
  logic                driver_clk;

  always_comb begin
    unique case (state_q)
      StateAck:  oe_next = acknowledge_q;
      StateRead: oe_next = ~transmit_q[3'd7-bit_q[2:0]];
      default:   oe_next = 1'b0;
    endcase
  end

  assign hold_done = (hold_q == HoldBits'(HoldCycles - 1));

  lul_clock_gate u_clock_gate_driver (
      .clk_i        (root_clk),
      .enable_i     (start_cond || stop_cond || scl_fall || drive_pending_q || !rst_ni),
      .test_enable_i(1'b0),
      .clk_o        (driver_clk)
  );

  always_ff @(posedge driver_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_pending_q <= 1'b0;
      hold_q          <= '0;
      oe_q            <= 1'b0;
    end else if (start_cond || stop_cond) begin
      drive_pending_q <= 1'b0;
      hold_q          <= '0;
      oe_q            <= 1'b0;
    end else if (scl_fall) begin
      drive_pending_q <= 1'b1;
      hold_q          <= '0;
    end else if (drive_pending_q) begin
      if (!hold_done) begin
        hold_q <= hold_q + 1'b1;
      end else if (!wait_q && !reg_req_q.valid) begin
        drive_pending_q <= 1'b0;
        oe_q            <= oe_next;
      end
    end
  end

  assign sda_oe_o = oe_q;

  // ==========================================================================
  // Wake term
  // ==========================================================================

  // START, STOP and the SCL edges fall in a filtered edge or a condition.
  assign bus_wake = (scl != scl_prev_q) || (sda != sda_prev_q) || condition_pending_q
                 || reg_req_q.valid || reg_rsp_i.valid || drive_pending_q || !rst_ni;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_q.valid |-> !wait_q)
  else $error("lul_i2c_target: request while the previous one is unanswered");

  // SDA moves only while the filtered SCL is low
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      oe_q
  ) |-> !scl || $past(
      start_cond || stop_cond
  ))
  else $error("lul_i2c_target: SDA changed while SCL was high");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_cond && stop_cond))
  else $error("lul_i2c_target: START and STOP together");

  // the root is open for every edge and condition behind it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (start_cond || stop_cond || scl_rise || scl_fall || sda_edge) |-> bus_wake)
  else $error("lul_i2c_target: bus event behind a closed root");

  // one request per byte, each answered before the target drives SDA
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_q.valid |=> !reg_req_q.valid)
  else $error("lul_i2c_target: request longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_q.valid |-> ##[1:HoldCycles - 1]
                   reg_rsp_i.valid)
  else $error("lul_i2c_target: register file answered too late for the SDA hold");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_i.valid |-> wait_q)
  else $error("lul_i2c_target: response without a request");

  // requests only inside an addressed transfer
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_q.valid |->
                   $past(state_q != StateIdle && state_q != StateAddress))
  else $error("lul_i2c_target: request outside an addressed transfer");
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
