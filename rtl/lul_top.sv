// ============================================================================
// lul_top.sv : Lullaby-LSTM electron-identification engine
// ============================================================================

module lul_top
  import lul_pkg::*;
#(
  parameter lul_cfg_t Cfg = LulCfgBarrel
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          bunch_reset_i,
  input  logic          [Layers-1:0]    layer_valid_i,
  input  lul_hit_t      [Layers-1:0]    layer_hit_i,
  output logic                          decision_valid_o,
  input  logic                          decision_ready_i,
  output lul_decision_t                 decision_o,
  input  logic                          scl_i,
  input  logic                          sda_i,
  output logic                          sda_oe_o,
  input  logic          [2:0]           i2c_address_sel_i,
  output logic                          alarm_o
);

  localparam int unsigned Copies      = Cfg.copies;
  localparam int unsigned RefreshBits = $clog2(Cfg.refresh_ticks);
  localparam int unsigned TimerBits   = 8;

  if (Cfg.refresh_ticks != (1 << RefreshBits)) begin : g_refresh_check
    $error("lul_top: Cfg.refresh_ticks must be a power of two");
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  lul_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ==========================================================================
  // Scrub tick and TMR refresh
  // ==========================================================================

  lul_config_t config_q;

  // SCRUB = 0 stops the scrubber only. The interval then runs for 256 cycles,
  // so the refresh strobe keeps coming within 1 ms at every SCRUB value.
  logic [TimerBits-1:0]   scrub_timer_q;
  logic [RefreshBits-1:0] refresh_tick_q;
  logic [TimerBits:0]     scrub_interval;
  logic                   interval_end;
  logic                   scrub_tick;
  logic                   refresh;

  assign scrub_interval = (config_q.scrub_interval == '0) ? (TimerBits + 1)'(1 << TimerBits)
                                                          : (TimerBits + 1)'(config_q.scrub_interval);

  // A SCRUB written below the running count ends the interval at once.
  assign interval_end = ((TimerBits + 1)'(scrub_timer_q) + 1'b1) >= scrub_interval;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      scrub_timer_q <= '0;
    end else if (interval_end) begin
      scrub_timer_q <= '0;
    end else begin
      scrub_timer_q <= scrub_timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      refresh_tick_q <= '0;
    end else if (interval_end) begin
      refresh_tick_q <= refresh_tick_q + 1'b1;
    end
  end

  assign scrub_tick = interval_end && (config_q.scrub_interval != '0);
  assign refresh    = interval_end && (refresh_tick_q == '1);

  // ==========================================================================
  // Slow control
  // ==========================================================================

  lul_reg_req_t    reg_req;
  lul_reg_rsp_t    reg_rsp;
  logic            config_error;
  logic            reload;
  lul_road_write_t road_write;
  logic            road_write_ready;
  logic [5:0]      road_read_index;
  lul_road_t       road_read;
  lul_param_req_t  param_req;
  lul_param_rsp_t  param_rsp;
  lul_status_t     status;
  logic            sda_drive;
  logic            alarm;

  lul_i2c_target #(
    .Cfg      (Cfg),
    .reg_req_t(lul_reg_req_t),
    .reg_rsp_t(lul_reg_rsp_t)
  ) u_i2c_target (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .scl_i        (scl_i),
    .sda_i        (sda_i),
    .sda_oe_o     (sda_drive),
    .address_sel_i(i2c_address_sel_i),
    .reg_req_o    (reg_req),
    .reg_rsp_i    (reg_rsp)
  );

  lul_regfile #(
    .Cfg         (Cfg),
    .reg_req_t   (lul_reg_req_t),
    .reg_rsp_t   (lul_reg_rsp_t),
    .param_req_t (lul_param_req_t),
    .param_rsp_t (lul_param_rsp_t),
    .road_write_t(lul_road_write_t)
  ) u_regfile (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .refresh_i         (refresh),
    .reg_req_i         (reg_req),
    .reg_rsp_o         (reg_rsp),
    .config_o          (config_q),
    .config_error_o    (config_error),
    .reload_o          (reload),
    .road_write_o      (road_write),
    .road_write_ready_i(road_write_ready),
    .road_read_index_o (road_read_index),
    .road_read_i       (road_read),
    .param_req_o       (param_req),
    .param_rsp_i       (param_rsp),
    .status_i          (status),
    .alarm_o           (alarm)
  );

  // ==========================================================================
  // Hit ingest
  // ==========================================================================

  logic               event_valid;
  logic               event_ready;
  lul_event_t         event_data;
  lul_ingest_events_t ingest_events;
  logic               ingest_loss;

  lul_ingest #(
    .Cfg    (Cfg),
    .event_t(lul_event_t)
  ) u_ingest (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .refresh_i    (refresh),
    .bunch_reset_i(bunch_reset_i),
    .layer_valid_i(layer_valid_i),
    .layer_hit_i  (layer_hit_i),
    .config_i     (config_q),
    .event_valid_o(event_valid),
    .event_o      (event_data),
    .event_ready_i(event_ready),
    .events_o     (ingest_events),
    .loss_o       (ingest_loss)
  );

  // ==========================================================================
  // Road builder and candidate pool
  // ==========================================================================

  lul_cand_write_t cand_write;
  logic            event_parity;
  logic            road_parity;
  logic            road_error;
  logic            road_loss;

  // The builder gates its own clock and keeps its TMR registers on clk_i.
  lul_road_builder #(
    .Cfg         (Cfg),
    .event_t     (lul_event_t),
    .road_write_t(lul_road_write_t),
    .cand_write_t(lul_cand_write_t)
  ) u_road_builder (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .refresh_i         (refresh),
    .event_valid_i     (event_valid),
    .event_i           (event_data),
    .event_ready_o     (event_ready),
    .road_write_i      (road_write),
    .road_write_ready_o(road_write_ready),
    .road_read_index_i (road_read_index),
    .road_read_o       (road_read),
    .config_i          (config_q),
    .config_error_i    (config_error),
    .cand_write_o      (cand_write),
    .event_parity_o    (event_parity),
    .road_parity_o     (road_parity),
    .road_error_o      (road_error),
    .loss_o            (road_loss)
  );

  lul_cand_head_t                 cand_head;
  logic                           cand_pop;
  lul_record_read_t               record_read;
  lul_record_word_t               record_data;
  lul_release_t                   release_entry;
  logic                           cand_overflow;
  logic                           cand_accepted;
  logic                           queue_loss;
  logic [$clog2(QueueDepth+1)-1:0] queue_occupancy;

  lul_candidate_queue #(
    .Cfg          (Cfg),
    .cand_write_t (lul_cand_write_t),
    .cand_head_t  (lul_cand_head_t),
    .record_read_t(lul_record_read_t),
    .release_t    (lul_release_t)
  ) u_candidate_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .refresh_i    (refresh),
    .cand_write_i (cand_write),
    .head_o       (cand_head),
    .pop_i        (cand_pop),
    .record_read_i(record_read),
    .record_data_o(record_data),
    .release_i    (release_entry),
    .overflow_o   (cand_overflow),
    .accepted_o   (cand_accepted),
    .loss_o       (queue_loss),
    .occupancy_o  (queue_occupancy)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  lul_issue_t              issue;
  lul_x_vec_t              x_vec;
  logic       [Slots-1:0][1:0] slot_gen;
  logic                    road_start_valid;
  logic                    road_start_slot;
  lul_verdict_t            verdict;
  logic       [Slots-1:0]  verdict_due;
  lul_retire_t             retire;
  logic                    retire_ready;
  logic       [Slots-1:0]  slot_busy;
  logic       [Slots-1:0]  slot_bank;
  logic                    input_error;
  logic                    bank_active;

  lul_sequencer #(
    .Cfg          (Cfg),
    .cand_head_t  (lul_cand_head_t),
    .record_read_t(lul_record_read_t),
    .release_t    (lul_release_t),
    .issue_t      (lul_issue_t),
    .verdict_t    (lul_verdict_t),
    .retire_t     (lul_retire_t)
  ) u_sequencer (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .refresh_i         (refresh),
    .cand_head_i       (cand_head),
    .cand_pop_o        (cand_pop),
    .record_read_o     (record_read),
    .record_data_i     (record_data),
    .release_o         (release_entry),
    .bank_active_i     (bank_active),
    .issue_o           (issue),
    .x_o               (x_vec),
    .slot_gen_o        (slot_gen),
    .road_start_valid_o(road_start_valid),
    .road_start_slot_o (road_start_slot),
    .verdict_i         (verdict),
    .verdict_due_o     (verdict_due),
    .retire_o          (retire),
    .retire_ready_i    (retire_ready),
    .slot_busy_o       (slot_busy),
    .slot_bank_o       (slot_bank),
    .input_error_o     (input_error)
  );

  // ==========================================================================
  // Parameter store
  // ==========================================================================

  lul_fetch_req_t [Copies-1:0] fetch_req;
  lul_fetch_rsp_t [Copies-1:0] fetch_rsp;
  logic                        bank_valid;
  logic                        checking;
  logic                        shadow_held;
  logic                        reload_done;
  logic                        reload_failed;
  logic                        write_refused;
  logic                        fetch_single;
  logic                        fetch_double;
  logic                        scrub_corrected;
  logic                        scrub_double;

  lul_param_store #(
    .Cfg        (Cfg),
    .fetch_req_t(lul_fetch_req_t),
    .fetch_rsp_t(lul_fetch_rsp_t),
    .param_req_t(lul_param_req_t),
    .param_rsp_t(lul_param_rsp_t)
  ) u_param_store (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .refresh_i        (refresh),
    .fetch_i          (fetch_req),
    .fetch_o          (fetch_rsp),
    .host_req_i       (param_req),
    .host_rsp_o       (param_rsp),
    .reload_i         (reload),
    .crc_expected_i   (config_q.crc_expected),
    .scrub_tick_i     (scrub_tick),
    .slot_busy_i      (slot_busy),
    .slot_bank_i      (slot_bank),
    .bank_active_o    (bank_active),
    .bank_valid_o     (bank_valid),
    .checking_o       (checking),
    .shadow_held_o    (shadow_held),
    .reload_done_o    (reload_done),
    .reload_failed_o  (reload_failed),
    .write_refused_o  (write_refused),
    .fetch_single_o   (fetch_single),
    .fetch_double_o   (fetch_double),
    .scrub_corrected_o(scrub_corrected),
    .scrub_double_o   (scrub_double)
  );

  // ==========================================================================
  // Datapath copies
  // ==========================================================================

  lul_h_vec_t   [Slots-1:0]             h_committed;
  lul_c_vec_t   [Slots-1:0]             c_committed;
  lul_h_vec_t   [Copies-1:0][Slots-1:0] h_latest;
  lul_issue_t   [Copies-1:0]            sums_next;
  lul_sums_t    [Copies-1:0]            sums;
  lul_result_t  [Copies-1:0]            results;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    // Each unit builds its own roots from the free clock and wakes on its inputs.
    lul_mac_array #(
      .Cfg        (Cfg),
      .issue_t    (lul_issue_t),
      .fetch_req_t(lul_fetch_req_t),
      .fetch_rsp_t(lul_fetch_rsp_t),
      .sums_t     (lul_sums_t)
    ) u_mac_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .refresh_i    (refresh),
      .issue_i      (issue),
      .x_i          (x_vec),
      .h_committed_i(h_committed),
      .h_latest_i   (h_latest[copy]),
      .fetch_o      (fetch_req[copy]),
      .fetch_i      (fetch_rsp[copy]),
      .sums_next_o  (sums_next[copy]),
      .sums_o       (sums[copy])
    );

    lul_activation #(
      .Cfg     (Cfg),
      .issue_t (lul_issue_t),
      .sums_t  (lul_sums_t),
      .result_t(lul_result_t)
    ) u_activation (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .refresh_i    (refresh),
      .sums_next_i  (sums_next[copy]),
      .sums_i       (sums[copy]),
      .c_committed_i(c_committed),
      .result_o     (results[copy])
    );
  end

  // ==========================================================================
  // Fault manager
  // ==========================================================================

  logic mismatch;
  logic corrected_first;
  logic corrected_second;
  logic double_fault;

  lul_fault_manager #(
    .Cfg      (Cfg),
    .result_t (lul_result_t),
    .verdict_t(lul_verdict_t)
  ) u_fault_manager (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .refresh_i         (refresh),
    .result_i          (results),
    .slot_gen_i        (slot_gen),
    .road_start_valid_i(road_start_valid),
    .road_start_slot_i (road_start_slot),
    .verdict_due_i     (verdict_due),
    .threshold_i       (config_q.threshold),
    .h_committed_o     (h_committed),
    .c_committed_o     (c_committed),
    .h_latest_o        (h_latest),
    .verdict_o         (verdict),
    .mismatch_o        (mismatch),
    .corrected_first_o (corrected_first),
    .corrected_second_o(corrected_second),
    .double_fault_o    (double_fault)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  logic decision_sent;
  logic decision_valid;

  lul_output #(
    .Cfg     (Cfg),
    .retire_t(lul_retire_t)
  ) u_output (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .refresh_i       (refresh),
    .retire_i        (retire),
    .retire_ready_o  (retire_ready),
    .loss_i          (ingest_loss | road_loss | queue_loss),
    .config_error_i  (config_error),
    .decision_valid_o(decision_valid),
    .decision_ready_i(decision_ready_i),
    .decision_o      (decision_o),
    .sent_o          (decision_sent)
  );

  // Outputs are held low by the internal reset itself, so they are quiet
  // during reset even where a flop has not yet seen a reset edge.
  assign decision_valid_o = decision_valid & rst_n;
  assign sda_oe_o         = sda_drive & rst_n;
  assign alarm_o          = alarm & rst_n;

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    status                  = '0;
    status.ingest           = ingest_events;
    status.event_parity     = event_parity;
    status.road_parity      = road_parity;
    status.road_error       = road_error;
    status.cand_accepted    = cand_accepted;
    status.cand_overflow    = cand_overflow;
    status.road_done        = retire.valid & retire_ready & ~retire.uncorrectable
                              & ~retire.param_error & ~retire.input_error;
    status.road_aborted     = retire.valid & retire_ready
                              & (retire.uncorrectable | retire.param_error | retire.input_error);
    status.mismatch         = mismatch;
    status.corrected_first  = corrected_first;
    status.corrected_second = corrected_second;
    status.double_fault     = double_fault;
    status.uncorrectable    = retire.valid & retire_ready & retire.uncorrectable;
    status.param_double     = fetch_double;
    status.param_single     = fetch_single;
    status.scrub_corrected  = scrub_corrected;
    status.scrub_double     = scrub_double;
    status.input_error      = input_error;
    status.decision_sent    = decision_sent;
    status.reload_done      = reload_done;
    status.reload_failed    = reload_failed;
    status.write_refused    = write_refused;
    status.bank_active      = bank_active;
    status.bank_valid       = bank_valid;
    status.checking         = checking;
    status.shadow_held      = shadow_held;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // decision port
  assert property (@(posedge clk_i) disable iff (!rst_n)
    decision_valid_o && !decision_ready_i |=> decision_valid_o && $stable(decision_o))
  else $error("decision word changed while waiting");

  // pool never over its depth
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(queue_occupancy) <= QueueDepth)
  else $error("candidate pool over its depth");

  // port quiet in reset
  assert property (@(posedge clk_i) !rst_n |-> !decision_valid_o && !sda_oe_o && !alarm_o)
  else $error("port active in reset");
`endif
  // verilator coverage_on

endmodule
