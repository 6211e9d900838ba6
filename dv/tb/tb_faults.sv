// ============================================================================
// tb_faults.sv : upset and stuck-at hooks of the top-level testbench
// ============================================================================

// ----------------------------------------------------------------------------
// Hierarchical names, the only place the testbench names design registers
// ----------------------------------------------------------------------------

`define LUL_DUT         tb_top.dut
`define LUL_BANK        `LUL_DUT.u_param_store.bank_q
`define LUL_MAC0        `LUL_DUT.g_copy[0].u_mac_array
`define LUL_MAC1        `LUL_DUT.g_copy[1].u_mac_array
`define LUL_ACT0        `LUL_DUT.g_copy[0].u_activation
`define LUL_ACT1        `LUL_DUT.g_copy[1].u_activation
`define LUL_RESULT      `LUL_DUT.u_fault_manager.step_q
`define LUL_HEAD_RESULT `LUL_DUT.u_fault_manager.head_q
`define LUL_COMMITTED0  `LUL_DUT.u_fault_manager.g_committed[0]
`define LUL_COMMITTED1  `LUL_DUT.u_fault_manager.g_committed[1]
`define LUL_SLOT0       `LUL_DUT.u_sequencer.g_slot[0].u_slot
`define LUL_SLOT1       `LUL_DUT.u_sequencer.g_slot[1].u_slot
`define LUL_COUNTER     `LUL_DUT.u_ingest.u_counter.copy_q
`define LUL_BUSY        `LUL_DUT.u_candidate_queue.u_busy.copy_q
`define LUL_LAYER       `LUL_DUT.u_ingest.g_layer[5].u_layer
`define LUL_EVENT       `LUL_DUT.u_road_builder.event_q
`define LUL_HEADER      `LUL_DUT.u_candidate_queue.header_q
`define LUL_RECORDS     `LUL_DUT.u_candidate_queue.u_records.g_flops.memory_q
`define LUL_OUT_QUEUE   `LUL_DUT.u_output
`define LUL_ROAD_ENTRY  `LUL_DUT.u_road_builder.g_table[7].u_entry
`define LUL_CONFIG      `LUL_DUT.u_regfile.u_guarded
`define LUL_REFRESH     `LUL_DUT.refresh_tick_q
`define LUL_SCRUB_TIMER `LUL_DUT.scrub_timer_q
`define LUL_SCRUB       `LUL_DUT.config_q.scrub_interval
`define LUL_RESET_SYNC  `LUL_DUT.u_reset_sync
`define LUL_GATE_ROAD   `LUL_DUT.u_road_builder.u_clock_gate.enable_q
`define LUL_GATE_ROAD_CLK `LUL_DUT.u_road_builder.u_clock_gate.clk_i
`define LUL_ROOT_ROAD   `LUL_DUT.u_road_builder.u_root_gate.enable_q
`define LUL_ROOT_POOL   `LUL_DUT.u_candidate_queue.u_root_gate.enable_q
`define LUL_COPY_ROOT_ROAD `LUL_DUT.u_road_builder.g_copy_root
`define LUL_COPY_ROOT_POOL `LUL_DUT.u_candidate_queue.g_copy_root
`define LUL_GATE_BANK0  `LUL_DUT.u_param_store.g_bank[0].u_bank_clock_gate.enable_q
`define LUL_GATE_BANK1  `LUL_DUT.u_param_store.g_bank[1].u_bank_clock_gate.enable_q
`define LUL_GATE_MAC0   `LUL_MAC0.u_root_gate.enable_q
`define LUL_GATE_MAC1   `LUL_MAC1.u_root_gate.enable_q
`define LUL_GATE_ACT0   `LUL_ACT0.u_root_gate.enable_q
`define LUL_GATE_ACT1   `LUL_ACT1.u_root_gate.enable_q
`define LUL_ROOT_FM     `LUL_DUT.u_fault_manager
`define LUL_ROOT_SEQ    `LUL_DUT.u_sequencer
`define LUL_FLAGS0      `LUL_DUT.u_fault_manager.g_slot_flags[0].u_flags
`define LUL_FLAGS1      `LUL_DUT.u_fault_manager.g_slot_flags[1].u_flags
`define LUL_HEAD_FLAGS  `LUL_LAYER.u_head_flags.copy_q
`define LUL_GATE_INGEST `LUL_DUT.u_ingest.u_root_gate.enable_q
`define LUL_COPY_ROOT   `LUL_DUT.u_ingest.g_copy_root
`define LUL_GATE_ENTRY  `LUL_LAYER.u_entry_gate.enable_q
`define LUL_ROAD_BUSY   `LUL_DUT.u_road_builder.u_buffers.copy_q
`define LUL_LANES0      `LUL_MAC0.input_activation_q
`define LUL_LANES1      `LUL_MAC1.input_activation_q
`define LUL_LATE0       `LUL_MAC0.u_stage_valid
`define LUL_LATE1       `LUL_MAC1.u_stage_valid
`define LUL_TMR_COUNTER `LUL_DUT.u_ingest.u_counter
`define LUL_TMR_BUSY    `LUL_DUT.u_candidate_queue.u_busy
`define LUL_TMR_SLOT0   `LUL_SLOT0.u_control
`define LUL_TMR_SLOT1   `LUL_SLOT1.u_control
`define LUL_THRESHOLD   `LUL_DUT.config_q.threshold
`define LUL_EMIT        `LUL_DUT.u_road_builder

module tb_faults
  import lul_pkg::*;
  import lul_tb_pkg::*;
(
    lul_tb_if vif
);

  typedef logic [1023:0] vector_t;

  // registers of the road builder's window compare, targets of straw_window_upset
  localparam int EmitStraw = lul_tb_upset_tests_pkg::FtEmitStraw;
  localparam int EmitLow   = lul_tb_upset_tests_pkg::FtEmitLow;
  localparam int EmitHigh  = lul_tb_upset_tests_pkg::FtEmitHigh;
  localparam int EmitStep  = lul_tb_upset_tests_pkg::FtEmitStep;

  // --------------------------------------------------------------------------
  // Register access by target
  // --------------------------------------------------------------------------

  // The products of a lane group are held as two carry-save words of its
  // tree, so a product target reaches the sum word of the tree of its lane.
  function automatic vector_t peek(int target, int copy, int index);
    case (target)
      FtParamWord: return vector_t'(`LUL_BANK[copy][index]);
`ifdef LUL_ENDCAP
      FtProduct:    return vector_t'(`LUL_MAC0.csa_pair_q[index%Gates][0]);
      FtLaneWeight: return vector_t'(`LUL_MAC0.lane_weight_q[index]);
      FtGateSum:    return vector_t'(`LUL_MAC0.gate_q);
      FtCell:       return vector_t'(`LUL_ACT0.cell_q);
      FtOutputGate: return vector_t'(`LUL_ACT0.output_digits_q);
`else
      FtProduct:
      return copy == 0 ? vector_t'(`LUL_MAC0.csa_pair_q[index%Gates][0]) :
          vector_t'(`LUL_MAC1.csa_pair_q[index%Gates][0]);
      FtLaneWeight:
      return copy == 0 ? vector_t'(`LUL_MAC0.lane_weight_q[index]) :
          vector_t'(`LUL_MAC1.lane_weight_q[index]);
      FtGateSum:
      return copy == 0 ? vector_t'(`LUL_MAC0.gate_q) : vector_t'(`LUL_MAC1.gate_q);
      FtCell: return copy == 0 ? vector_t'(`LUL_ACT0.cell_q) : vector_t'(`LUL_ACT1.cell_q);
      FtOutputGate:
      return copy == 0 ? vector_t'(`LUL_ACT0.output_digits_q) : vector_t'(`LUL_ACT1.output_digits_q);
`endif
      FtResult: return vector_t'(`LUL_RESULT[copy][index]);
      FtHeadResult: return vector_t'(`LUL_HEAD_RESULT[copy][index]);
      FtCommittedH:
      return index == 0 ? vector_t'(`LUL_COMMITTED0.u_h.copy_q[copy]) :
          vector_t'(`LUL_COMMITTED1.u_h.copy_q[copy]);
      FtCommittedC:
      return index == 0 ? vector_t'(`LUL_COMMITTED0.u_c.copy_q[copy]) :
          vector_t'(`LUL_COMMITTED1.u_c.copy_q[copy]);
      FtSlotRoad:
      return index == 0 ? vector_t'(`LUL_SLOT0.u_road.copy_q[copy]) :
          vector_t'(`LUL_SLOT1.u_road.copy_q[copy]);
      FtSlotRecords:
      return index == 0 ? vector_t'(`LUL_SLOT0.u_records.copy_q[copy]) :
          vector_t'(`LUL_SLOT1.u_records.copy_q[copy]);
      FtSlotControl:
      return index == 0 ? vector_t'(`LUL_SLOT0.u_control.copy_q[copy]) :
          vector_t'(`LUL_SLOT1.u_control.copy_q[copy]);
      FtCounter:   return vector_t'(`LUL_COUNTER[copy]);
      FtBusy:      return vector_t'(`LUL_BUSY[copy]);
      FtFifoEntry: return vector_t'(`LUL_LAYER.storage_q[index]);
      FtFifoHead:  return vector_t'(`LUL_LAYER.head_code_q);
      FtEventHit:  return vector_t'(`LUL_EVENT[index]);
      FtHeader:    return vector_t'(`LUL_HEADER[index]);
      FtRecord:    return vector_t'(`LUL_RECORDS[index]);
      FtOutQueue:  return vector_t'(`LUL_OUT_QUEUE.storage_q[index]);
      FtRoadEntry: return vector_t'(`LUL_ROAD_ENTRY.copy_q[copy]);
      FtConfig:    return vector_t'(`LUL_CONFIG.copy_q[copy]);
      FtHeadFlags: return vector_t'(`LUL_HEAD_FLAGS[copy]);
      FtBuilderBusy: return vector_t'(`LUL_ROAD_BUSY[copy]);
`ifdef LUL_ENDCAP
      FtLaneInput: return vector_t'(`LUL_LANES0[index]);
`else
      FtLaneInput:
      return copy == 0 ? vector_t'(`LUL_LANES0[index]) : vector_t'(`LUL_LANES1[index]);
`endif
      EmitStraw:   return vector_t'(`LUL_EMIT.emit_straw_q);
      EmitLow:     return vector_t'(`LUL_EMIT.emit_low_q);
      EmitHigh:    return vector_t'(`LUL_EMIT.emit_high_q);
      EmitStep:    return vector_t'(`LUL_EMIT.emit_step_q);
      default:     return '0;
    endcase
  endfunction

  // Writes are deposits: the register keeps the value until the design
  // loads it again
  function automatic void poke(int target, int copy, int index, vector_t value);
    case (target)
      FtParamWord: `LUL_BANK[copy][index] = value[CodeBits-1:0];
`ifdef LUL_ENDCAP
      FtProduct:    `LUL_MAC0.csa_pair_q[index%Gates][0] = value[SumWidth-1:0];
      FtLaneWeight: `LUL_MAC0.lane_weight_q[index] = value[WeightWidth-1:0];
      FtGateSum:    `LUL_MAC0.gate_q = value[Gates*SumWidth-1:0];
      FtCell:       `LUL_ACT0.cell_q = value[CellWidth-1:0];
      FtOutputGate: `LUL_ACT0.output_digits_q = value[SigWidth-1:0];
`else
      FtProduct:
      if (copy == 0) `LUL_MAC0.csa_pair_q[index%Gates][0] = value[SumWidth-1:0];
      else `LUL_MAC1.csa_pair_q[index%Gates][0] = value[SumWidth-1:0];
      FtLaneWeight:
      if (copy == 0) `LUL_MAC0.lane_weight_q[index] = value[WeightWidth-1:0];
      else `LUL_MAC1.lane_weight_q[index] = value[WeightWidth-1:0];
      FtGateSum:
      if (copy == 0) `LUL_MAC0.gate_q = value[Gates*SumWidth-1:0];
      else `LUL_MAC1.gate_q = value[Gates*SumWidth-1:0];
      FtCell:
      if (copy == 0) `LUL_ACT0.cell_q = value[CellWidth-1:0];
      else `LUL_ACT1.cell_q = value[CellWidth-1:0];
      FtOutputGate:
      if (copy == 0) `LUL_ACT0.output_digits_q = value[SigWidth-1:0];
      else `LUL_ACT1.output_digits_q = value[SigWidth-1:0];
`endif
      FtResult: `LUL_RESULT[copy][index] = value[$bits(`LUL_RESULT[0][0])-1:0];
      FtHeadResult: `LUL_HEAD_RESULT[copy][index] = value[$bits(`LUL_HEAD_RESULT[0][0])-1:0];
      FtCommittedH:
      if (index == 0) `LUL_COMMITTED0.u_h.copy_q[copy] = value[Units*ActWidth-1:0];
      else `LUL_COMMITTED1.u_h.copy_q[copy] = value[Units*ActWidth-1:0];
      FtCommittedC:
      if (index == 0) `LUL_COMMITTED0.u_c.copy_q[copy] = value[Units*CellWidth-1:0];
      else `LUL_COMMITTED1.u_c.copy_q[copy] = value[Units*CellWidth-1:0];
      FtSlotRoad:
      if (index == 0) `LUL_SLOT0.u_road.copy_q[copy] = value[$bits(`LUL_SLOT0.u_road.copy_q[0])-1:0];
      else `LUL_SLOT1.u_road.copy_q[copy] = value[$bits(`LUL_SLOT1.u_road.copy_q[0])-1:0];
      FtSlotRecords:
      if (index == 0)
        `LUL_SLOT0.u_records.copy_q[copy] = value[$bits(`LUL_SLOT0.u_records.copy_q[0])-1:0];
      else `LUL_SLOT1.u_records.copy_q[copy] = value[$bits(`LUL_SLOT1.u_records.copy_q[0])-1:0];
      FtSlotControl:
      if (index == 0)
        `LUL_SLOT0.u_control.copy_q[copy] = value[$bits(`LUL_SLOT0.u_control.copy_q[0])-1:0];
      else `LUL_SLOT1.u_control.copy_q[copy] = value[$bits(`LUL_SLOT1.u_control.copy_q[0])-1:0];
      FtCounter:   `LUL_COUNTER[copy] = value[$bits(`LUL_COUNTER[0])-1:0];
      FtBusy:      `LUL_BUSY[copy] = value[$bits(`LUL_BUSY[0])-1:0];
      FtFifoEntry: `LUL_LAYER.storage_q[index] = value[HitCodeBits-1:0];
      FtFifoHead:  `LUL_LAYER.head_code_q = value[HitCodeBits-1:0];
      FtEventHit:  `LUL_EVENT[index] = value[$bits(`LUL_EVENT[0])-1:0];
      FtHeader:    `LUL_HEADER[index] = value[$bits(`LUL_HEADER[0])-1:0];
      FtRecord:    `LUL_RECORDS[index] = value[$bits(lul_record_word_t)-1:0];
      FtOutQueue:  `LUL_OUT_QUEUE.storage_q[index] = value[$bits(`LUL_OUT_QUEUE.storage_q[0])-1:0];
      FtRoadEntry: `LUL_ROAD_ENTRY.copy_q[copy] = value[$bits(lul_road_t)-1:0];
      FtConfig:    `LUL_CONFIG.copy_q[copy] = value[$bits(`LUL_CONFIG.copy_q[0])-1:0];
      FtHeadFlags: `LUL_HEAD_FLAGS[copy] = value[$bits(`LUL_HEAD_FLAGS[0])-1:0];
      FtBuilderBusy: `LUL_ROAD_BUSY[copy] = value[$bits(`LUL_ROAD_BUSY[0])-1:0];
`ifdef LUL_ENDCAP
      FtLaneInput: `LUL_LANES0[index] = value[$bits(`LUL_LANES0[0])-1:0];
`else
      FtLaneInput:
      if (copy == 0) `LUL_LANES0[index] = value[$bits(`LUL_LANES0[0])-1:0];
      else `LUL_LANES1[index] = value[$bits(`LUL_LANES1[0])-1:0];
`endif
      EmitStraw:   `LUL_EMIT.emit_straw_q = value[$bits(`LUL_EMIT.emit_straw_q)-1:0];
      EmitLow:     `LUL_EMIT.emit_low_q = value[$bits(`LUL_EMIT.emit_low_q)-1:0];
      EmitHigh:    `LUL_EMIT.emit_high_q = value[$bits(`LUL_EMIT.emit_high_q)-1:0];
      EmitStep:    `LUL_EMIT.emit_step_q = value[$bits(`LUL_EMIT.emit_step_q)-1:0];
      default:     ;
    endcase
  endfunction

  // valid, head, pass and unit of the stage that holds a datapath target
  function automatic bit stage_ok(int ch, int target, int copy);
    bit       valid;
    lul_tag_t tag;
    case (target)
`ifdef LUL_ENDCAP
      FtProduct, FtLaneWeight: begin
        valid = `LUL_MAC0.mul_valid_q;
        tag   = `LUL_MAC0.mul_tag_q;
      end
      FtGateSum: begin
        valid = `LUL_MAC0.out_valid_q;
        tag   = `LUL_MAC0.out_tag_q;
      end
`else
      FtProduct, FtLaneWeight: begin
        valid = copy == 0 ? `LUL_MAC0.mul_valid_q : `LUL_MAC1.mul_valid_q;
        tag   = copy == 0 ? `LUL_MAC0.mul_tag_q : `LUL_MAC1.mul_tag_q;
      end
      FtGateSum: begin
        valid = copy == 0 ? `LUL_MAC0.out_valid_q : `LUL_MAC1.out_valid_q;
        tag   = copy == 0 ? `LUL_MAC0.out_tag_q : `LUL_MAC1.out_tag_q;
      end
`endif
      default: return 1'b1;
    endcase
    if (valid !== 1'b1) return 1'b0;
    if (vif.fault_pass[ch] >= 0 && int'(tag.pass) != vif.fault_pass[ch]) return 1'b0;
    if (vif.fault_head[ch] >= 0 && int'(tag.head) != vif.fault_head[ch]) return 1'b0;
    if (vif.fault_unit[ch] >= 0 && int'(tag.unit) != vif.fault_unit[ch]) return 1'b0;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Entries named by their contents
  // --------------------------------------------------------------------------

  function automatic int header_entry(longint value);
    for (int e = 0; e < QueueDepth; e++) if (`LUL_HEADER[e][17:0] == value[17:0]) return e;
    return -1;
  endfunction

  // The record word of an entry, at either layout of the record memory. The
  // record of position fault_unit must hold the hit fields in value[29:18].
  function automatic int record_word(int ch);
    int entry = header_entry(vif.fault_value[ch]);
    int position = vif.fault_unit[ch];
    int word = vif.fault_index[ch];
    int address[2];
    if (entry < 0) return -1;
    address[0] = entry * RecordWords + word;
    address[1] = word * QueueDepth + entry;
    foreach (address[k]) begin
      lul_record_word_t records = `LUL_RECORDS[address[k]];
      if (records[position][11:0] == vif.fault_value[ch][29:18]) return address[k];
    end
    return -1;
  endfunction

  function automatic int find(int ch);
    int target = vif.fault_target[ch];
    longint value = vif.fault_value[ch];
    case (target)
      FtFifoEntry:
      for (int e = 0; e < 8; e++)
        if (`LUL_LAYER.storage_q[e][31:0] == value[31:0]) return e;
      FtEventHit:
      for (int b = 0; b < 2; b++)
        if (`LUL_EVENT[b].data.crossing == value[CrossingWidth-1:0] && `LUL_EVENT[b].data.mask != '0)
          return b;
      FtHeader: return header_entry(value);
      FtRecord: return record_word(ch);
      FtOutQueue:
      if ((int'(`LUL_OUT_QUEUE.control_q.write_ptr) - int'(`LUL_OUT_QUEUE.control_q.read_ptr) + 8) % 8
          > vif.fault_index[ch])
        return (int'(`LUL_OUT_QUEUE.control_q.read_ptr) + vif.fault_index[ch]) % 4;
      default: return vif.fault_index[ch];
    endcase
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------

  bit      armed    [4];
  bit      done     [4];
  int      countdown[4];
  vector_t last     [4];

  function automatic vector_t mask_of(int ch);
    vector_t mask = '0;
    mask[vif.fault_bit[ch]] = 1'b1;
    if (vif.fault_bit2[ch] >= 0) mask[vif.fault_bit2[ch]] = 1'b1;
    return mask;
  endfunction

  // The copies of a TMR register are checked to agree in the cycle after a
  // load, which an upset right after a load breaks. The builder's buffer
  // states, the head flags and the crossing counter load in most cycles, and
  // a road entry or the guarded configuration may be upset right after a
  // refresh, so that check is switched off in the upset register until two
  // edges have passed.
  int quiet_cycles = 0;
  int flags_quiet = 0;

  // A lost edge of one copy's flags gate leaves that copy apart until the
  // next load, so the copies' check is off for the flags meanwhile.
  always @(negedge vif.clk) begin
    if (flags_quiet > 0) begin
      flags_quiet--;
      if (flags_quiet == 0) begin
        $asserton(0, `LUL_FLAGS0);
        $asserton(0, `LUL_FLAGS1);
      end
    end
  end

  always @(negedge vif.clk) begin
    if (quiet_cycles > 0) begin
      quiet_cycles--;
      if (quiet_cycles == 0) begin
        $asserton(0, `LUL_DUT.u_road_builder.u_buffers);
        $asserton(0, `LUL_LAYER.u_head_flags);
        $asserton(0, `LUL_DUT.u_ingest.u_counter);
        $asserton(0, `LUL_ROAD_ENTRY);
        $asserton(0, `LUL_CONFIG);
        $asserton(0, `LUL_LATE0);
`ifndef LUL_ENDCAP
        $asserton(0, `LUL_LATE1);
`endif
      end
    end
  end

  function automatic void flip(int ch, int index);
    int                target = vif.fault_target[ch];
    int                copy = vif.fault_copy[ch];
    if (target == FtBuilderBusy) begin
      $assertoff(0, `LUL_DUT.u_road_builder.u_buffers);
      quiet_cycles = 3;
    end
    if (target == FtHeadFlags) begin
      $assertoff(0, `LUL_LAYER.u_head_flags);
      quiet_cycles = 3;
    end
    if (target == FtCounter) begin
      $assertoff(0, `LUL_DUT.u_ingest.u_counter);
      quiet_cycles = 3;
    end
    if (target == FtRoadEntry) begin
      $assertoff(0, `LUL_ROAD_ENTRY);
      quiet_cycles = 3;
    end
    if (target == FtConfig) begin
      $assertoff(0, `LUL_CONFIG);
      quiet_cycles = 3;
    end
    if (target inside {EmitStraw, EmitLow, EmitHigh, EmitStep})
      $display("NOTE    [hook cycle %0d] window compare register of target %0d held 0x%0h", cycle,
               target, peek(target, copy, index));
    poke(target, copy, index, peek(target, copy, index) ^ mask_of(ch));
    $display("NOTE    [hook cycle %0d] upset of target %0d copy %0d entry %0d bits %0d %0d", cycle,
             target, copy, index, vif.fault_bit[ch], vif.fault_bit2[ch]);
    done[ch] = 1'b1;
    vif.fault_count[ch]++;
  endfunction

  // cycle of the refresh period, the strobe comes in its last cycle
  function automatic int refresh_phase();
    int interval = (`LUL_SCRUB == 0) ? 256 : int'(`LUL_SCRUB);
    return int'(`LUL_REFRESH) * interval + int'(`LUL_SCRUB_TIMER);
  endfunction

  function automatic void serve(int ch);
    int      target = vif.fault_target[ch];
    int      copy = vif.fault_copy[ch];
    int      index = vif.fault_index[ch];
    vector_t now;

    if (vif.fault_request[ch] !== 1'b1) begin
      armed[ch] = 1'b0;
      return;
    end
    if (target inside {FtGateLatch, FtTmrGate}) return;
    if (!armed[ch]) begin
      armed[ch]     = 1'b1;
      done[ch]      = 1'b0;
      countdown[ch] = -1;
      last[ch]      = peek(target, copy, index);
      if (vif.fault_mode[ch] == FmLoad) return;
    end
    if (done[ch] && vif.fault_mode[ch] != FmStuck) return;

    case (vif.fault_mode[ch])
      FmNow: flip(ch, index);
      FmRefresh: if (refresh_phase() == vif.fault_delay[ch]) flip(ch, index);
      FmStuck: begin
        poke(target, copy, index, vector_t'(vif.fault_value[ch]));
        if (!done[ch]) vif.fault_count[ch]++;
        done[ch] = 1'b1;
      end
      FmLoad: begin
        now = peek(target, copy, index);
        if (countdown[ch] < 0 && now != last[ch] && stage_ok(ch, target, copy)) begin
          if (target != FtResult || vif.fault_unit[ch] < 0 ||
              now[22*vif.fault_unit[ch]+:22] != last[ch][22*vif.fault_unit[ch]+:22])
            countdown[ch] = vif.fault_delay[ch];
        end
        last[ch] = now;
        if (countdown[ch] == 0) flip(ch, index);
        else if (countdown[ch] > 0) countdown[ch]--;
      end
      FmMatch: begin
        int entry = find(ch);
        if (entry >= 0) flip(ch, entry);
      end
      default: ;
    endcase
  endfunction

  initial begin
    foreach (vif.fault_count[ch]) begin
      vif.fault_request[ch] = 1'b0;
      vif.fault_count[ch]   = 0;
    end
    vif.watch_bank = 0;
    vif.watch_word = 0;
    vif.gate_edges = 0;
  end

  always @(negedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) serve(ch);
    vif.tmr_differ = tmr_differ(vif.fault_target[0], vif.fault_index[0]);
  end

  // copies of the TMR register named by channel 0 disagree
  function automatic logic tmr_differ(int target, int index);
    if (!(target inside {FtCommittedH, FtCommittedC, FtSlotRoad, FtSlotRecords, FtSlotControl,
                         FtCounter, FtBusy, FtHeadFlags, FtBuilderBusy, FtRoadEntry, FtConfig}))
      return 1'bx;
    return peek(target, 0, index) != peek(target, 1, index) ||
        peek(target, 0, index) != peek(target, 2, index);
  endfunction

  // Root gate latches of the fault manager (index 5 here, FtGateLatch index
  // 8), the sequencer (6, 9) and the slots (7 and 8, 10 and 11). Copy 0 names
  // the data root, copies 1 to 3 the roots of TMR copies 0 to 2. The slots
  // have copy roots only.
  function automatic void flip_root_gate(int index, int copy);
    case ({4'(index), 2'(copy)})
      {4'd5, 2'd0}:
      `LUL_ROOT_FM.g_data_root[0].u_root_gate.enable_q =
          !`LUL_ROOT_FM.g_data_root[0].u_root_gate.enable_q;
      {4'd5, 2'd1}:
      `LUL_ROOT_FM.g_copy_root[0].u_copy_root_gate.enable_q =
          !`LUL_ROOT_FM.g_copy_root[0].u_copy_root_gate.enable_q;
      {4'd5, 2'd2}:
      `LUL_ROOT_FM.g_copy_root[1].u_copy_root_gate.enable_q =
          !`LUL_ROOT_FM.g_copy_root[1].u_copy_root_gate.enable_q;
      {4'd5, 2'd3}:
      `LUL_ROOT_FM.g_copy_root[2].u_copy_root_gate.enable_q =
          !`LUL_ROOT_FM.g_copy_root[2].u_copy_root_gate.enable_q;
      {4'd6, 2'd0}: `LUL_ROOT_SEQ.u_root_gate.enable_q = !`LUL_ROOT_SEQ.u_root_gate.enable_q;
      {4'd6, 2'd1}:
      `LUL_ROOT_SEQ.g_copy_root[0].u_copy_root_gate.enable_q =
          !`LUL_ROOT_SEQ.g_copy_root[0].u_copy_root_gate.enable_q;
      {4'd6, 2'd2}:
      `LUL_ROOT_SEQ.g_copy_root[1].u_copy_root_gate.enable_q =
          !`LUL_ROOT_SEQ.g_copy_root[1].u_copy_root_gate.enable_q;
      {4'd6, 2'd3}:
      `LUL_ROOT_SEQ.g_copy_root[2].u_copy_root_gate.enable_q =
          !`LUL_ROOT_SEQ.g_copy_root[2].u_copy_root_gate.enable_q;
      {4'd7, 2'd0}, {4'd7, 2'd1}:
      `LUL_SLOT0.g_copy_root[0].u_copy_root_gate.enable_q =
          !`LUL_SLOT0.g_copy_root[0].u_copy_root_gate.enable_q;
      {4'd7, 2'd2}:
      `LUL_SLOT0.g_copy_root[1].u_copy_root_gate.enable_q =
          !`LUL_SLOT0.g_copy_root[1].u_copy_root_gate.enable_q;
      {4'd7, 2'd3}:
      `LUL_SLOT0.g_copy_root[2].u_copy_root_gate.enable_q =
          !`LUL_SLOT0.g_copy_root[2].u_copy_root_gate.enable_q;
      {4'd8, 2'd0}, {4'd8, 2'd1}:
      `LUL_SLOT1.g_copy_root[0].u_copy_root_gate.enable_q =
          !`LUL_SLOT1.g_copy_root[0].u_copy_root_gate.enable_q;
      {4'd8, 2'd2}:
      `LUL_SLOT1.g_copy_root[1].u_copy_root_gate.enable_q =
          !`LUL_SLOT1.g_copy_root[1].u_copy_root_gate.enable_q;
      default:
      `LUL_SLOT1.g_copy_root[2].u_copy_root_gate.enable_q =
          !`LUL_SLOT1.g_copy_root[2].u_copy_root_gate.enable_q;
    endcase
  endfunction

  // A gate latch is upset while the clock is high and the latch holds, so
  // an enable that goes high gives the gated clock an extra rising edge. A
  // leaf gate behind a closed root sees no rising clock and stays
  // transparent, so an upset there is overwritten at once. The simulator
  // would keep the flipped value until the enable changes, so such a latch
  // is left alone and the upset is still counted as applied.
  always @(posedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) begin
      if (vif.fault_request[ch] !== 1'b1 || vif.fault_target[ch] != FtGateLatch) continue;
      if (armed[ch]) continue;
      armed[ch] = 1'b1;
      #1;
      case (vif.fault_index[ch])
        0:
        if (`LUL_GATE_ROAD_CLK) `LUL_GATE_ROAD = !`LUL_GATE_ROAD;
        else $display("NOTE    [hook cycle %0d] road builder gate latch transparent", cycle);
        1: `LUL_GATE_BANK0 = !`LUL_GATE_BANK0;
        2: `LUL_GATE_BANK1 = !`LUL_GATE_BANK1;
        8, 9, 10, 11: flip_root_gate(vif.fault_index[ch] - 3, vif.fault_copy[ch]);
        12: `LUL_ROOT_ROAD = !`LUL_ROOT_ROAD;
        13: `LUL_ROOT_POOL = !`LUL_ROOT_POOL;
`ifdef LUL_ENDCAP
        3: `LUL_GATE_MAC0 = !`LUL_GATE_MAC0;
        4: `LUL_GATE_ACT0 = !`LUL_GATE_ACT0;
`else
        3:
        if (vif.fault_copy[ch] == 0) `LUL_GATE_MAC0 = !`LUL_GATE_MAC0;
        else `LUL_GATE_MAC1 = !`LUL_GATE_MAC1;
        4:
        if (vif.fault_copy[ch] == 0) `LUL_GATE_ACT0 = !`LUL_GATE_ACT0;
        else `LUL_GATE_ACT1 = !`LUL_GATE_ACT1;
`endif
        5: `LUL_GATE_INGEST = !`LUL_GATE_INGEST;
        6:
        case (vif.fault_copy[ch])
          0: `LUL_COPY_ROOT[0].u_copy_root_gate.enable_q = !`LUL_COPY_ROOT[0].u_copy_root_gate.enable_q;
          1: `LUL_COPY_ROOT[1].u_copy_root_gate.enable_q = !`LUL_COPY_ROOT[1].u_copy_root_gate.enable_q;
          default:
          `LUL_COPY_ROOT[2].u_copy_root_gate.enable_q = !`LUL_COPY_ROOT[2].u_copy_root_gate.enable_q;
        endcase
        default: `LUL_GATE_ENTRY = !`LUL_GATE_ENTRY;
      endcase
      $display("NOTE    [hook cycle %0d] upset gate latch %0d of copy %0d", cycle,
               vif.fault_index[ch], vif.fault_copy[ch]);
      vif.fault_count[ch]++;
    end
  end

  // the same for the gate of one copy of a TMR register
  bit was_open;
  bit transparent;
  always @(posedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) begin
      if (vif.fault_request[ch] !== 1'b1 || vif.fault_target[ch] != FtTmrGate) continue;
      if (armed[ch]) continue;
      armed[ch] = 1'b1;
      #1;
      transparent = 1'b0;
      case (vif.fault_index[ch])
        0: was_open = flip_tmr_gate_counter(vif.fault_copy[ch]);
        1: was_open = flip_tmr_gate_busy(vif.fault_copy[ch], transparent);
        2: was_open = flip_tmr_gate_slot0(vif.fault_copy[ch]);
        4: was_open = flip_copy_root(1'b0, vif.fault_copy[ch]);
        5: was_open = flip_copy_root(1'b1, vif.fault_copy[ch]);
        default: was_open = flip_tmr_gate_slot1(vif.fault_copy[ch]);
      endcase
      $display("NOTE    [hook cycle %0d] upset gate latch of TMR register %0d copy %0d, %s", cycle,
               vif.fault_index[ch], vif.fault_copy[ch],
               transparent ? "transparent behind a closed root" :
               was_open ? "closed early" : "extra edge");
      if (!was_open && !transparent) vif.gate_edges++;
      vif.fault_count[ch]++;
    end
  end

  // generate indices must be constants, so each copy is named
  function automatic bit flip_tmr_gate_counter(int copy);
    bit old;
    case (copy)
      0: begin
        old = `LUL_TMR_COUNTER.g_copy[0].u_clock_gate.enable_q;
        `LUL_TMR_COUNTER.g_copy[0].u_clock_gate.enable_q = !old;
      end
      1: begin
        old = `LUL_TMR_COUNTER.g_copy[1].u_clock_gate.enable_q;
        `LUL_TMR_COUNTER.g_copy[1].u_clock_gate.enable_q = !old;
      end
      default: begin
        old = `LUL_TMR_COUNTER.g_copy[2].u_clock_gate.enable_q;
        `LUL_TMR_COUNTER.g_copy[2].u_clock_gate.enable_q = !old;
      end
    endcase
    return old;
  endfunction

  // The pool's copy gates sit behind its copy roots and are left alone while
  // their root is closed, as the builder's gate latch is.
  function automatic bit flip_tmr_gate_busy(int copy, output bit transparent);
    bit old;
    case (copy)
      0: begin
        old = `LUL_TMR_BUSY.g_copy[0].u_clock_gate.enable_q;
        transparent = !`LUL_TMR_BUSY.g_copy[0].u_clock_gate.clk_i;
        if (!transparent) `LUL_TMR_BUSY.g_copy[0].u_clock_gate.enable_q = !old;
      end
      1: begin
        old = `LUL_TMR_BUSY.g_copy[1].u_clock_gate.enable_q;
        transparent = !`LUL_TMR_BUSY.g_copy[1].u_clock_gate.clk_i;
        if (!transparent) `LUL_TMR_BUSY.g_copy[1].u_clock_gate.enable_q = !old;
      end
      default: begin
        old = `LUL_TMR_BUSY.g_copy[2].u_clock_gate.enable_q;
        transparent = !`LUL_TMR_BUSY.g_copy[2].u_clock_gate.clk_i;
        if (!transparent) `LUL_TMR_BUSY.g_copy[2].u_clock_gate.enable_q = !old;
      end
    endcase
    return old;
  endfunction

  // copy root of the road builder (pool 0) or the candidate pool (pool 1)
  function automatic bit flip_copy_root(bit pool, int copy);
    bit old;
    case ({pool, 2'(copy)})
      3'b000: begin
        old = `LUL_COPY_ROOT_ROAD[0].u_copy_root_gate.enable_q;
        `LUL_COPY_ROOT_ROAD[0].u_copy_root_gate.enable_q = !old;
      end
      3'b001: begin
        old = `LUL_COPY_ROOT_ROAD[1].u_copy_root_gate.enable_q;
        `LUL_COPY_ROOT_ROAD[1].u_copy_root_gate.enable_q = !old;
      end
      3'b010: begin
        old = `LUL_COPY_ROOT_ROAD[2].u_copy_root_gate.enable_q;
        `LUL_COPY_ROOT_ROAD[2].u_copy_root_gate.enable_q = !old;
      end
      3'b100: begin
        old = `LUL_COPY_ROOT_POOL[0].u_copy_root_gate.enable_q;
        `LUL_COPY_ROOT_POOL[0].u_copy_root_gate.enable_q = !old;
      end
      3'b101: begin
        old = `LUL_COPY_ROOT_POOL[1].u_copy_root_gate.enable_q;
        `LUL_COPY_ROOT_POOL[1].u_copy_root_gate.enable_q = !old;
      end
      default: begin
        old = `LUL_COPY_ROOT_POOL[2].u_copy_root_gate.enable_q;
        `LUL_COPY_ROOT_POOL[2].u_copy_root_gate.enable_q = !old;
      end
    endcase
    return old;
  endfunction

  function automatic bit flip_tmr_gate_slot0(int copy);
    bit old;
    case (copy)
      0: begin
        old = `LUL_TMR_SLOT0.g_copy[0].u_clock_gate.enable_q;
        `LUL_TMR_SLOT0.g_copy[0].u_clock_gate.enable_q = !old;
      end
      1: begin
        old = `LUL_TMR_SLOT0.g_copy[1].u_clock_gate.enable_q;
        `LUL_TMR_SLOT0.g_copy[1].u_clock_gate.enable_q = !old;
      end
      default: begin
        old = `LUL_TMR_SLOT0.g_copy[2].u_clock_gate.enable_q;
        `LUL_TMR_SLOT0.g_copy[2].u_clock_gate.enable_q = !old;
      end
    endcase
    return old;
  endfunction

  function automatic bit flip_tmr_gate_slot1(int copy);
    bit old;
    case (copy)
      0: begin
        old = `LUL_TMR_SLOT1.g_copy[0].u_clock_gate.enable_q;
        `LUL_TMR_SLOT1.g_copy[0].u_clock_gate.enable_q = !old;
      end
      1: begin
        old = `LUL_TMR_SLOT1.g_copy[1].u_clock_gate.enable_q;
        `LUL_TMR_SLOT1.g_copy[1].u_clock_gate.enable_q = !old;
      end
      default: begin
        old = `LUL_TMR_SLOT1.g_copy[2].u_clock_gate.enable_q;
        `LUL_TMR_SLOT1.g_copy[2].u_clock_gate.enable_q = !old;
      end
    endcase
    return old;
  endfunction

  // --------------------------------------------------------------------------
  // Views for the tests
  // --------------------------------------------------------------------------

  longint  cycle = 0;
  vector_t watched;

  always @(posedge vif.clk) begin
    cycle++;
    vif.hook_cycle    <= cycle;
    vif.refresh_phase <= refresh_phase();
    vif.config_view   <= vector_t'(`LUL_CONFIG.q_o);
    if (`LUL_ROAD_ENTRY.q_o !== vif.road_entry) begin
      vif.road_entry        <= `LUL_ROAD_ENTRY.q_o;
      vif.road_entry_change <= cycle;
    end
    if (vector_t'(`LUL_BANK[vif.watch_bank][vif.watch_word]) !== watched) begin
      watched = vector_t'(`LUL_BANK[vif.watch_bank][vif.watch_word]);
      vif.watch_change <= cycle;
    end
  end

  // --------------------------------------------------------------------------
  // Parameter word and reset-synchronizer hooks of the existing tests
  // --------------------------------------------------------------------------

  // Flip bits of a stored parameter code word
  always @(negedge vif.clk) begin
    if (vif.inject_request === 1'b1) begin
      `LUL_BANK[vif.inject_bank][vif.inject_word] =
          `LUL_BANK[vif.inject_bank][vif.inject_word] ^ vif.inject_mask;
    end
  end

  // Hold one reset-synchronizer flop at its reset value. The whole chain is
  // forced, to its settled value with one stage cleared, because a bit of a
  // variable cannot be forced on its own.
  bit       upset_active = 1'b0;
  bit [7:0] upset_value;
  always @(negedge vif.clk) begin
    if (vif.upset_request === 1'b1 && !upset_active) begin
      upset_active = 1'b1;
      case (vif.upset_chain)
        0: begin
          upset_value = 8'(`LUL_RESET_SYNC.g_chain[0].chain_q) & ~(8'h01 << vif.upset_stage);
          force `LUL_RESET_SYNC.g_chain[0].chain_q = upset_value;
        end
        1: begin
          upset_value = 8'(`LUL_RESET_SYNC.g_chain[1].chain_q) & ~(8'h01 << vif.upset_stage);
          force `LUL_RESET_SYNC.g_chain[1].chain_q = upset_value;
        end
        default: begin
          upset_value = 8'(`LUL_RESET_SYNC.g_chain[2].chain_q) & ~(8'h01 << vif.upset_stage);
          force `LUL_RESET_SYNC.g_chain[2].chain_q = upset_value;
        end
      endcase
    end else if (vif.upset_request !== 1'b1 && upset_active) begin
      upset_active = 1'b0;
      release `LUL_RESET_SYNC.g_chain[0].chain_q;
      release `LUL_RESET_SYNC.g_chain[1].chain_q;
      release `LUL_RESET_SYNC.g_chain[2].chain_q;
    end
  end

  // --------------------------------------------------------------------------
  // Gate enables and loads of single flops
  // --------------------------------------------------------------------------

  // A result-buffer or flag gate is forced closed from a falling edge to just
  // after the next rising edge, so it loses exactly that edge. The channel
  // waits for unit fault_unit of result buffer fault_index to change in
  // either slot, then for fault_delay falling edges, and then drops the next
  // edge that the gate of that slot would pass. Only a dropped edge counts
  // as applied.

  localparam int GateResult = lul_tb_review_tests_pkg::FtResultGate;
  localparam int GateFlags  = lul_tb_review_tests_pkg::FtFlagsGate;
  localparam int LateHidden = lul_tb_review_tests_pkg::FtLateHidden;
  localparam int GateWatch  = lul_tb_review_tests_pkg::FmGateWatch;
  localparam int FlagsSlot  = lul_tb_upset_tests_pkg::FtFlagsGateSlot;

  // the flag gate of a named slot is served as the flag gate of any slot
  function automatic int gate_kind(int target);
    return target == FlagsSlot ? GateFlags : target;
  endfunction

  bit      gate_armed   [4];
  int      gate_slot    [4];
  int      gate_wait    [4];
  vector_t gate_last    [4][2];
  bit      gate_held    [4];
  int      late_seen    [4];

  function automatic vector_t result_unit(int slot, int buffer, int unit);
    vector_t entry = peek(FtResult, slot, buffer);
    return vector_t'(entry[22*unit+:22]);
  endfunction

  // Entries never written since power-up hold unknown bits in a four-state
  // simulator, where the chip holds some value. A lost edge can leave such
  // an entry in a compare, so unknown bits are set to zero when a gate
  // channel arms. Entries without unknown bits are left alone, because a
  // deposit into a register that a gated clock loads is not ordered alike
  // by both simulators.
`ifdef LUL_ENDCAP
  localparam int ResultBuffers = 3;
`else
  localparam int ResultBuffers = 4;
`endif

  function automatic void settle_results();
    for (int s = 0; s < 2; s++)
      for (int b = 0; b < ResultBuffers; b++) begin
        vector_t step = peek(FtResult, s, b);
        vector_t head = peek(FtHeadResult, s, b);
        if ($isunknown(step)) begin
          for (int i = 0; i < 1024; i++) if ($isunknown(step[i])) step[i] = 1'b0;
          poke(FtResult, s, b, step);
        end
        if ($isunknown(head)) begin
          for (int i = 0; i < 1024; i++) if ($isunknown(head[i])) head[i] = 1'b0;
          poke(FtHeadResult, s, b, head);
        end
      end
  endfunction

  // The flags are a TMR register, and the gate of copy 0 loses the edge.
  function automatic bit gate_wanted(int kind, int slot, int buffer);
    if (kind == GateFlags)
      return slot == 0 ? `LUL_FLAGS0.g_copy[0].u_clock_gate.enable_i :
          `LUL_FLAGS1.g_copy[0].u_clock_gate.enable_i;
    case ({slot[0], buffer[1:0]})
      3'b000: return `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[0].u_clock_gate_buffer.enable_i;
      3'b001: return `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[1].u_clock_gate_buffer.enable_i;
      3'b010: return `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[2].u_clock_gate_buffer.enable_i;
      3'b100: return `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[0].u_clock_gate_buffer.enable_i;
      3'b101: return `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[1].u_clock_gate_buffer.enable_i;
      3'b110: return `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[2].u_clock_gate_buffer.enable_i;
`ifndef LUL_ENDCAP
      3'b011: return `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[3].u_clock_gate_buffer.enable_i;
      3'b111: return `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[3].u_clock_gate_buffer.enable_i;
`endif
      default: return 1'b0;
    endcase
  endfunction

  // generate indices must be constants, so every gate is named
  task automatic hold_gate(int kind, int slot, int buffer, bit hold);
    if (kind == GateFlags) begin
      if (hold && slot == 0) begin
        $assertoff(0, `LUL_FLAGS0);
        force `LUL_FLAGS0.g_copy[0].u_clock_gate.enable_q = 1'b0;
      end
      if (hold && slot == 1) begin
        $assertoff(0, `LUL_FLAGS1);
        force `LUL_FLAGS1.g_copy[0].u_clock_gate.enable_q = 1'b0;
      end
      if (!hold && slot == 0) release `LUL_FLAGS0.g_copy[0].u_clock_gate.enable_q;
      if (!hold && slot == 1) release `LUL_FLAGS1.g_copy[0].u_clock_gate.enable_q;
      if (hold) flags_quiet = 3;
      return;
    end
    case ({hold, slot[0], buffer[1:0]})
      4'b1000: force `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[0].u_clock_gate_buffer.enable_q = 1'b0;
      4'b1001: force `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[1].u_clock_gate_buffer.enable_q = 1'b0;
      4'b1010: force `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[2].u_clock_gate_buffer.enable_q = 1'b0;
      4'b1100: force `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[0].u_clock_gate_buffer.enable_q = 1'b0;
      4'b1101: force `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[1].u_clock_gate_buffer.enable_q = 1'b0;
      4'b1110: force `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[2].u_clock_gate_buffer.enable_q = 1'b0;
      4'b0000: release `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[0].u_clock_gate_buffer.enable_q;
      4'b0001: release `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[1].u_clock_gate_buffer.enable_q;
      4'b0010: release `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[2].u_clock_gate_buffer.enable_q;
      4'b0100: release `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[0].u_clock_gate_buffer.enable_q;
      4'b0101: release `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[1].u_clock_gate_buffer.enable_q;
      4'b0110: release `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[2].u_clock_gate_buffer.enable_q;
`ifndef LUL_ENDCAP
      4'b1011: force `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[3].u_clock_gate_buffer.enable_q = 1'b0;
      4'b1111: force `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[3].u_clock_gate_buffer.enable_q = 1'b0;
      4'b0011: release `LUL_DUT.u_fault_manager.g_buffer_slot[0].g_buffer[3].u_clock_gate_buffer.enable_q;
      4'b0111: release `LUL_DUT.u_fault_manager.g_buffer_slot[1].g_buffer[3].u_clock_gate_buffer.enable_q;
`endif
      default: ;
    endcase
  endtask

  // The late h7 load is one bit of the voted stage valids. A lost or added
  // load is an upset of copy 0 of that bit, which the vote hides.
  localparam int LateBit = 3;

  function automatic bit late_hidden(int copy);
`ifdef LUL_ENDCAP
    return `LUL_MAC0.late_hidden_q;
`else
    return copy == 0 ? `LUL_MAC0.late_hidden_q : `LUL_MAC1.late_hidden_q;
`endif
  endfunction

  function automatic void flip_late_hidden(int copy);
`ifdef LUL_ENDCAP
    $assertoff(0, `LUL_LATE0);
    `LUL_LATE0.copy_q[0][LateBit] = !`LUL_LATE0.copy_q[0][LateBit];
`else
    if (copy == 0) begin
      $assertoff(0, `LUL_LATE0);
      `LUL_LATE0.copy_q[0][LateBit] = !`LUL_LATE0.copy_q[0][LateBit];
    end else begin
      $assertoff(0, `LUL_LATE1);
      `LUL_LATE1.copy_q[0][LateBit] = !`LUL_LATE1.copy_q[0][LateBit];
    end
`endif
    quiet_cycles = 3;
  endfunction

  // Late h7 load of datapath fault_copy. With fault_bit 0 the load seen for
  // the (fault_delay + 1)th time is dropped. With fault_bit 1 a load is added
  // fault_delay falling edges after the first one seen.
  function automatic void serve_late_hidden(int ch);
    int copy = vif.fault_copy[ch];
    bit now = late_hidden(copy);
    if (gate_wait[ch] == -2) return;
    if (vif.fault_bit[ch] == 0) begin
      if (!now) return;
      if (late_seen[ch]++ < vif.fault_delay[ch]) return;
    end else begin
      if (late_seen[ch] == 0) begin
        if (now) late_seen[ch] = 1;
        gate_wait[ch] = vif.fault_delay[ch];
        return;
      end
      if (gate_wait[ch] > 0) begin
        gate_wait[ch]--;
        return;
      end
      if (now) return;
    end
    flip_late_hidden(copy);
    gate_wait[ch] = -2;
    $display("NOTE    [hook cycle %0d] late h7 load of copy %0d %s", cycle, copy,
             vif.fault_bit[ch] == 0 ? "dropped" : "added");
    vif.fault_count[ch]++;
  endfunction

  always @(negedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) begin
      automatic int kind = gate_kind(vif.fault_target[ch]);
      automatic int only = (vif.fault_target[ch] == FlagsSlot) ? vif.fault_copy[ch] : -1;
      automatic int buffer = vif.fault_index[ch];
      if (vif.fault_request[ch] !== 1'b1 || vif.fault_mode[ch] != GateWatch ||
          !(kind inside {GateResult, GateFlags, LateHidden})) begin
        gate_armed[ch] = 1'b0;
        continue;
      end
      if (!gate_armed[ch]) begin
        gate_armed[ch] = 1'b1;
        gate_slot[ch]  = -1;
        gate_wait[ch]  = -1;
        late_seen[ch]  = 0;
        if (kind != LateHidden) settle_results();
        for (int s = 0; s < 2; s++) gate_last[ch][s] = result_unit(s, buffer, vif.fault_unit[ch]);
        continue;
      end
      if (kind == LateHidden) begin
        serve_late_hidden(ch);
        continue;
      end
      if (gate_wait[ch] == -2) continue;

      // the watched entry changes, then the delay runs out
      if (gate_slot[ch] < 0) begin
        for (int s = 0; s < 2; s++) begin
          automatic vector_t now = result_unit(s, buffer, vif.fault_unit[ch]);
          if (gate_slot[ch] < 0 && now !== gate_last[ch][s] && (only < 0 || s == only)) begin
            gate_slot[ch] = s;
            gate_wait[ch] = vif.fault_delay[ch];
          end
          gate_last[ch][s] = now;
        end
        if (gate_slot[ch] < 0) continue;
      end
      if (gate_wait[ch] > 0) begin
        gate_wait[ch]--;
        continue;
      end

      // the first edge the gate would pass from here is lost
      if (gate_wanted(kind, gate_slot[ch], buffer) !== 1'b1) continue;
      hold_gate(kind, gate_slot[ch], buffer, 1'b1);
      gate_held[ch] = 1'b1;
      gate_wait[ch] = -2;
      $display("NOTE    [hook cycle %0d] %s gate of slot %0d buffer %0d held closed for one edge",
               cycle, kind == GateFlags ? "flags" : "result", gate_slot[ch], buffer);
      vif.fault_count[ch]++;
    end
  end

  always @(posedge vif.clk) begin
    #1;
    for (int ch = 0; ch < 4; ch++) begin
      if (!gate_held[ch]) continue;
      hold_gate(gate_kind(vif.fault_target[ch]), gate_slot[ch], vif.fault_index[ch], 1'b0);
      gate_held[ch] = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Pool headers, event buffers and stage valid flops of the upset tests
  // --------------------------------------------------------------------------

  localparam int MatchLater   = lul_tb_upset_tests_pkg::FmMatchLater;
  localparam int MatchWaiting = lul_tb_upset_tests_pkg::FmMatchWaiting;
  localparam int StageIdle    = lul_tb_upset_tests_pkg::FmStageIdle;
  localparam int StageValid   = lul_tb_upset_tests_pkg::FtStageValid;

  // {road, crossing} of a slot's road header, TMR copy 0
  function automatic logic [17:0] slot_road(int slot);
    vector_t road = peek(FtSlotRoad, 0, slot);
    return road[17:0];
  endfunction

  // a pool entry that is busy and loaded in neither slot
  function automatic bit waiting(int entry, longint value);
    vector_t busy = vector_t'(`LUL_BUSY[0]);
    if (busy[entry] !== 1'b1) return 1'b0;
    for (int s = 0; s < 2; s++) if (slot_road(s) == value[17:0]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic stage_valid(int copy, int stage);
`ifdef LUL_ENDCAP
    case (stage)
      0: return `LUL_MAC0.mul_valid_q;
      1: return `LUL_MAC0.sum_valid_q;
      default: return `LUL_MAC0.out_valid_q;
    endcase
`else
    case ({copy[0], stage[1:0]})
      3'b000: return `LUL_MAC0.mul_valid_q;
      3'b001: return `LUL_MAC0.sum_valid_q;
      3'b010: return `LUL_MAC0.out_valid_q;
      3'b100: return `LUL_MAC1.mul_valid_q;
      3'b101: return `LUL_MAC1.sum_valid_q;
      default: return `LUL_MAC1.out_valid_q;
    endcase
`endif
  endfunction

  // The valids are voted, so one upset flop is one copy of the stage valid
  // register. Copy 0 of that bit is set, and the vote hides it until the
  // next load or refresh rewrites it.
  function automatic void set_stage_valid(int copy, int stage);
`ifdef LUL_ENDCAP
    $assertoff(0, `LUL_LATE0);
    `LUL_LATE0.copy_q[0][stage] = 1'b1;
`else
    if (copy == 0) begin
      $assertoff(0, `LUL_LATE0);
      `LUL_LATE0.copy_q[0][stage] = 1'b1;
    end else begin
      $assertoff(0, `LUL_LATE1);
      `LUL_LATE1.copy_q[0][stage] = 1'b1;
    end
`endif
    quiet_cycles = 3;
  endfunction

  // multiply stage of a copy holds a bundle of the tag asked for
  function automatic bit tag_seen(int ch);
    bit       valid;
    lul_tag_t tag;
`ifdef LUL_ENDCAP
    valid = `LUL_MAC0.mul_valid_q;
    tag   = `LUL_MAC0.mul_tag_q;
`else
    valid = vif.fault_copy[ch] == 0 ? `LUL_MAC0.mul_valid_q : `LUL_MAC1.mul_valid_q;
    tag   = vif.fault_copy[ch] == 0 ? `LUL_MAC0.mul_tag_q : `LUL_MAC1.mul_tag_q;
`endif
    if (valid !== 1'b1) return 1'b0;
    if (vif.fault_pass[ch] >= 0 && int'(tag.pass) != vif.fault_pass[ch]) return 1'b0;
    if (vif.fault_head[ch] >= 0 && int'(tag.head) != vif.fault_head[ch]) return 1'b0;
    if (vif.fault_unit[ch] >= 0 && int'(tag.unit) != vif.fault_unit[ch]) return 1'b0;
    return 1'b1;
  endfunction

  // FmMatchLater counts fault_delay falling edges from the first one that
  // finds the entry and flips it if it still holds the value. FmMatchWaiting
  // flips a pool header while its candidate waits. FtStageValid waits for
  // the tag in the multiply stage, then for the stage fault_index to pass
  // that bundle and go idle, then for fault_delay more falling edges, and
  // sets the stage's valid flop in the next idle cycle.
  bit upset_armed[4];
  int upset_entry[4];
  int upset_wait [4];
  int upset_state[4];

  always @(negedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) begin
      automatic int mode = vif.fault_mode[ch];
      automatic int entry;
      if (vif.fault_request[ch] !== 1'b1 || !(mode inside {MatchLater, MatchWaiting, StageIdle})) begin
        upset_armed[ch] = 1'b0;
        continue;
      end
      if (!upset_armed[ch]) begin
        upset_armed[ch] = 1'b1;
        upset_entry[ch] = -1;
        upset_wait[ch]  = vif.fault_delay[ch];
        upset_state[ch] = 0;
      end
      if (upset_state[ch] < 0) continue;

      case (mode)
        MatchLater: begin
          entry = find(ch);
          if (upset_entry[ch] < 0) begin
            if (entry < 0) continue;
            upset_entry[ch] = entry;
          end
          if (upset_wait[ch] > 0) begin
            upset_wait[ch]--;
            continue;
          end
          if (entry == upset_entry[ch]) flip(ch, entry);
          else
            $display("NOTE    [hook cycle %0d] entry of target %0d gone before the upset", cycle,
                     vif.fault_target[ch]);
          upset_state[ch] = -1;
        end
        MatchWaiting: begin
          entry = header_entry(vif.fault_value[ch]);
          if (entry < 0 || !waiting(entry, vif.fault_value[ch])) continue;
          flip(ch, entry);
          upset_state[ch] = -1;
        end
        default: begin
          automatic int copy = vif.fault_copy[ch];
          automatic int stage = vif.fault_index[ch];
          automatic logic valid = stage_valid(copy, stage);
          if (upset_state[ch] == 0) begin
            if (!tag_seen(ch)) continue;
            upset_state[ch] = (stage == 0) ? 2 : 1;
            continue;
          end
          if (upset_state[ch] == 1) begin
            if (valid === 1'b1) upset_state[ch] = 2;
            continue;
          end
          if (upset_state[ch] == 2) begin
            if (valid !== 1'b0) continue;
            upset_state[ch] = 3;
          end
          if (upset_wait[ch] > 0) begin
            upset_wait[ch]--;
            continue;
          end
          if (valid !== 1'b0) continue;
          set_stage_valid(copy, stage);
          $display("NOTE    [hook cycle %0d] valid of stage %0d of copy %0d set in an idle cycle",
                   cycle, stage, copy);
          vif.fault_count[ch]++;
          upset_state[ch] = -1;
        end
      endcase
    end
  end

  // last write of a first-pass head result and the road of each slot
  vector_t head_seen[2][2];

  always @(posedge vif.clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int b = 0; b < 2; b++) begin
        automatic vector_t head = peek(FtHeadResult, s, b);
        if (head !== head_seen[s][b]) begin
          head_seen[s][b] = head;
          vif.head_write[s] <= cycle;
        end
      end
      vif.slot_road[s] <= slot_road(s);
    end
  end

  // --------------------------------------------------------------------------
  // Root gates of the units
  // --------------------------------------------------------------------------

  // Each unit builds a data root (u_root_gate) and, where it holds TMR
  // registers, a root per copy (g_copy_root[k].u_copy_root_gate). A request
  // for a root that a unit does not build is refused with a message and never
  // counts as applied.
  //
  // A lost edge holds the latch closed from a falling edge whose gate wants
  // the next edge to just after that edge. An extra edge opens the latch just
  // after a rising edge that the gate did not pass.

  localparam int RootGate  = lul_tb_power_tests_pkg::FtRootGate;
  localparam int RootWatch = lul_tb_power_tests_pkg::FmRootWatch;
  localparam int RootLost  = lul_tb_power_tests_pkg::RootLostEdge;

  typedef enum int {
    RootRead,
    RootWanted,
    RootFlip,
    RootHold,
    RootRelease
  } root_op_e;

`define LUL_ROOT_OPS(GATE) \
  case (op) \
    RootRead:   value = GATE.enable_q; \
    RootWanted: value = GATE.enable_i; \
    RootFlip:   GATE.enable_q = !GATE.enable_q; \
    RootHold:   force GATE.enable_q = 1'b0; \
    default:    release GATE.enable_q; \
  endcase

  // Leaf gates behind a data root (root codes 240 and up): the pool's header
  // gate (240) and records gate (241), and the output entry gate of the
  // entry at the write pointer (240), that entry being kept from the read of
  // the enable to the release. Code 248 of the output flips its witness
  // flop, as an extra edge that finds a word waiting at a stalled port.
  int leaf_entry = 0;

  // unit as in lul_tb_power_tests_pkg::lul_root_unit_e, root -1 for the data root
  task automatic root_gate(int unit, int root, root_op_e op, output logic value, output bit found);
    value = 1'bx;
    found = 1'b1;
    case ({unit[7:0], root[7:0]})
      16'h00FF: `LUL_ROOT_OPS(`LUL_DUT.u_ingest.u_root_gate)
      16'h0000: `LUL_ROOT_OPS(`LUL_DUT.u_ingest.g_copy_root[0].u_copy_root_gate)
      16'h0001: `LUL_ROOT_OPS(`LUL_DUT.u_ingest.g_copy_root[1].u_copy_root_gate)
      16'h0002: `LUL_ROOT_OPS(`LUL_DUT.u_ingest.g_copy_root[2].u_copy_root_gate)
      16'h01FF: `LUL_ROOT_OPS(`LUL_DUT.u_road_builder.u_root_gate)
      16'h0100: `LUL_ROOT_OPS(`LUL_DUT.u_road_builder.g_copy_root[0].u_copy_root_gate)
      16'h0101: `LUL_ROOT_OPS(`LUL_DUT.u_road_builder.g_copy_root[1].u_copy_root_gate)
      16'h0102: `LUL_ROOT_OPS(`LUL_DUT.u_road_builder.g_copy_root[2].u_copy_root_gate)
      16'h02FF: `LUL_ROOT_OPS(`LUL_DUT.u_candidate_queue.u_root_gate)
      16'h0200: `LUL_ROOT_OPS(`LUL_DUT.u_candidate_queue.g_copy_root[0].u_copy_root_gate)
      16'h0201: `LUL_ROOT_OPS(`LUL_DUT.u_candidate_queue.g_copy_root[1].u_copy_root_gate)
      16'h0202: `LUL_ROOT_OPS(`LUL_DUT.u_candidate_queue.g_copy_root[2].u_copy_root_gate)
      16'h03FF: `LUL_ROOT_OPS(`LUL_DUT.u_sequencer.u_root_gate)
      16'h0300: `LUL_ROOT_OPS(`LUL_DUT.u_sequencer.g_copy_root[0].u_copy_root_gate)
      16'h0301: `LUL_ROOT_OPS(`LUL_DUT.u_sequencer.g_copy_root[1].u_copy_root_gate)
      16'h0302: `LUL_ROOT_OPS(`LUL_DUT.u_sequencer.g_copy_root[2].u_copy_root_gate)
      16'h04FF: `LUL_ROOT_OPS(`LUL_DUT.u_fault_manager.g_data_root[0].u_root_gate)
      16'h0400: `LUL_ROOT_OPS(`LUL_DUT.u_fault_manager.g_copy_root[0].u_copy_root_gate)
      16'h0401: `LUL_ROOT_OPS(`LUL_DUT.u_fault_manager.g_copy_root[1].u_copy_root_gate)
      16'h0402: `LUL_ROOT_OPS(`LUL_DUT.u_fault_manager.g_copy_root[2].u_copy_root_gate)
      16'h05FF: `LUL_ROOT_OPS(`LUL_MAC0.u_root_gate)
      16'h06FF: `LUL_ROOT_OPS(`LUL_ACT0.u_root_gate)
`ifndef LUL_ENDCAP
      16'h07FF: `LUL_ROOT_OPS(`LUL_MAC1.u_root_gate)
      16'h08FF: `LUL_ROOT_OPS(`LUL_ACT1.u_root_gate)
`endif
      16'h09FF: `LUL_ROOT_OPS(`LUL_DUT.u_param_store.u_root_gate)
      16'h0900: `LUL_ROOT_OPS(`LUL_DUT.u_param_store.g_copy_root[0].u_copy_root_gate)
      16'h0901: `LUL_ROOT_OPS(`LUL_DUT.u_param_store.g_copy_root[1].u_copy_root_gate)
      16'h0902: `LUL_ROOT_OPS(`LUL_DUT.u_param_store.g_copy_root[2].u_copy_root_gate)
      16'h0AFF: `LUL_ROOT_OPS(`LUL_DUT.u_regfile.u_root_gate)
      16'h0A00: `LUL_ROOT_OPS(`LUL_DUT.u_regfile.g_copy_root[0].u_copy_root_gate)
      16'h0A01: `LUL_ROOT_OPS(`LUL_DUT.u_regfile.g_copy_root[1].u_copy_root_gate)
      16'h0A02: `LUL_ROOT_OPS(`LUL_DUT.u_regfile.g_copy_root[2].u_copy_root_gate)
      16'h0BFF: `LUL_ROOT_OPS(`LUL_DUT.u_output.u_root_gate)
      16'h0B00: `LUL_ROOT_OPS(`LUL_DUT.u_output.g_copy_root[0].u_copy_root_gate)
      16'h0B01: `LUL_ROOT_OPS(`LUL_DUT.u_output.g_copy_root[1].u_copy_root_gate)
      16'h0B02: `LUL_ROOT_OPS(`LUL_DUT.u_output.g_copy_root[2].u_copy_root_gate)
      16'h0BF8:
      case (op)
        RootRead: value = !(`LUL_DUT.decision_valid_o && !`LUL_DUT.decision_ready_i);
        RootFlip: `LUL_DUT.u_output.witness_q = !`LUL_DUT.u_output.witness_q;
        default: found = 1'b0;
      endcase
      16'h02F0: `LUL_ROOT_OPS(`LUL_DUT.u_candidate_queue.u_clock_gate_header)
      16'h02F1: `LUL_ROOT_OPS(`LUL_DUT.u_candidate_queue.u_clock_gate_records)
      16'h0BF0: begin
        if (op inside {RootRead, RootWanted}) leaf_entry = int'(`LUL_DUT.u_output.control_q.write_ptr[1:0]);
        case (leaf_entry)
          0: `LUL_ROOT_OPS(`LUL_DUT.u_output.g_entry[0].u_clock_gate_entry)
          1: `LUL_ROOT_OPS(`LUL_DUT.u_output.g_entry[1].u_clock_gate_entry)
          2: `LUL_ROOT_OPS(`LUL_DUT.u_output.g_entry[2].u_clock_gate_entry)
          default: `LUL_ROOT_OPS(`LUL_DUT.u_output.g_entry[3].u_clock_gate_entry)
        endcase
      end
      default: found = 1'b0;
    endcase
  endtask


`undef LUL_ROOT_OPS

  bit root_armed[4];
  bit root_done [4];
  bit root_held [4];
  int root_quiet[4];
  int root_unit [4];

  // A lost edge leaves a TMR copy or a data register behind by design, which
  // the design's own assertions report, so they are off for a few cycles
  // after it and the test judges the words. A lost copy-root edge reaches
  // the unit alone, a lost data-root edge also the units it feeds (unit -1).
  function automatic void root_asserts(int unit, bit on);
    case (unit)
      -1: if (on) $asserton(0, `LUL_DUT); else $assertoff(0, `LUL_DUT);
      0: if (on) $asserton(0, `LUL_DUT.u_ingest); else $assertoff(0, `LUL_DUT.u_ingest);
      1: if (on) $asserton(0, `LUL_DUT.u_road_builder); else $assertoff(0, `LUL_DUT.u_road_builder);
      2:
      if (on) $asserton(0, `LUL_DUT.u_candidate_queue);
      else $assertoff(0, `LUL_DUT.u_candidate_queue);
      3: if (on) $asserton(0, `LUL_DUT.u_sequencer); else $assertoff(0, `LUL_DUT.u_sequencer);
      4:
      if (on) $asserton(0, `LUL_DUT.u_fault_manager);
      else $assertoff(0, `LUL_DUT.u_fault_manager);
      5: if (on) $asserton(0, `LUL_MAC0); else $assertoff(0, `LUL_MAC0);
      6: if (on) $asserton(0, `LUL_ACT0); else $assertoff(0, `LUL_ACT0);
`ifndef LUL_ENDCAP
      7: if (on) $asserton(0, `LUL_MAC1); else $assertoff(0, `LUL_MAC1);
      8: if (on) $asserton(0, `LUL_ACT1); else $assertoff(0, `LUL_ACT1);
`endif
      9: if (on) $asserton(0, `LUL_DUT.u_param_store); else $assertoff(0, `LUL_DUT.u_param_store);
      10: if (on) $asserton(0, `LUL_DUT.u_regfile); else $assertoff(0, `LUL_DUT.u_regfile);
      11: if (on) $asserton(0, `LUL_DUT.u_output); else $assertoff(0, `LUL_DUT.u_output);
      default: ;
    endcase
  endfunction

  function automatic bit root_request(int ch);
    return vif.fault_request[ch] === 1'b1 && vif.fault_target[ch] == RootGate &&
        vif.fault_mode[ch] == RootWatch;
  endfunction

  task automatic root_missing(int ch);
    $display("ERROR   [hook cycle %0d] no root gate of unit %0d root %0d in this design", cycle,
             vif.fault_index[ch], vif.fault_copy[ch]);
    root_done[ch] = 1'b1;
  endtask

  // lost edges, and arming
  always @(negedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) begin
      automatic logic value;
      automatic bit   found;
      if (root_quiet[ch] > 0) begin
        root_quiet[ch]--;
        if (root_quiet[ch] == 0) root_asserts(root_unit[ch], 1'b1);
      end
      if (!root_request(ch)) begin
        root_armed[ch] = 1'b0;
        continue;
      end
      if (!root_armed[ch]) begin
        root_armed[ch] = 1'b1;
        root_done[ch]  = 1'b0;
      end
      if (root_done[ch] || vif.fault_bit[ch] != RootLost) continue;
      root_gate(vif.fault_index[ch], vif.fault_copy[ch], RootWanted, value, found);
      if (!found) begin
        root_missing(ch);
        continue;
      end
      if (value !== 1'b1) continue;
      root_gate(vif.fault_index[ch], vif.fault_copy[ch], RootHold, value, found);
      root_held[ch]  = 1'b1;
      root_done[ch]  = 1'b1;
      root_unit[ch]  = (vif.fault_copy[ch] < 0 || vif.fault_copy[ch] >= 240) ? -1 :
          vif.fault_index[ch];
      root_quiet[ch] = (root_unit[ch] < 0) ? 64 : 3;
      root_asserts(root_unit[ch], 1'b0);
      $display({"NOTE    [hook cycle %0d] root gate of unit %0d root %0d held closed for one ",
                "edge, assertions of %s off for %0d cycles"}, cycle, vif.fault_index[ch],
               vif.fault_copy[ch], (root_unit[ch] < 0) ? "the design" : "the unit",
               root_quiet[ch]);
      vif.fault_count[ch]++;
    end
  end

  // end of a lost edge, and extra edges
  always @(posedge vif.clk) begin
    #1;
    for (int ch = 0; ch < 4; ch++) begin
      automatic logic value;
      automatic bit   found;
      if (root_held[ch]) begin
        root_gate(vif.fault_index[ch], vif.fault_copy[ch], RootRelease, value, found);
        root_held[ch] = 1'b0;
      end
      if (!root_request(ch) || !root_armed[ch] || root_done[ch] || vif.fault_bit[ch] == RootLost)
        continue;
      root_gate(vif.fault_index[ch], vif.fault_copy[ch], RootRead, value, found);
      if (!found) begin
        root_missing(ch);
        continue;
      end
      if (value !== 1'b0) continue;
      root_gate(vif.fault_index[ch], vif.fault_copy[ch], RootFlip, value, found);
      root_done[ch] = 1'b1;
      $display("NOTE    [hook cycle %0d] root gate of unit %0d root %0d opened for an extra edge",
               cycle, vif.fault_index[ch], vif.fault_copy[ch]);
      vif.fault_count[ch]++;
    end
  end

  // --------------------------------------------------------------------------
  // THRESHOLD commits and head-result loads
  // --------------------------------------------------------------------------

  // Commits and loads are stamped at the edge after them, so the distance
  // between two stamps is exact. A load that leaves a buffer unchanged is
  // not seen.
  logic    [7:0] threshold_seen;
  vector_t       head_buffer_seen[2][2];

  always @(posedge vif.clk) begin
    if (`LUL_THRESHOLD !== threshold_seen) begin
      threshold_seen = `LUL_THRESHOLD;
      vif.threshold_change <= cycle;
    end
    for (int s = 0; s < 2; s++) begin
      for (int b = 0; b < 2; b++) begin
        automatic vector_t head = peek(FtHeadResult, s, b);
        if (head !== head_buffer_seen[s][b]) begin
          head_buffer_seen[s][b]   = head;
          vif.head_load[s][b]      <= cycle;
          vif.head_load_road[s][b] <= slot_road(s);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Back door of the parameter load and the road table
  // --------------------------------------------------------------------------

  // The environment's back door (lul_tb_pkg::lul_backdoor) deposits what a
  // front-door load, its passing check and the road writes leave: the code
  // words of the loaded bank, the expected and computed CRC, the check state
  // and the bank pointer, the CRC field of the register file with its parity
  // and staged byte, and each road entry with its parity and the register
  // file's staged bytes. TMR registers get all three copies. The handshake registers
  // of the word port, the host byte access and the I2C target are left, since
  // the next access writes them before they are read. A gate-level netlist
  // has none of these names, so the section is left out there and the
  // environment uses the front door.
`ifndef LUL_GATE_LEVEL
`define LUL_BACKDOOR_STORE  `LUL_DUT.u_param_store
`define LUL_BACKDOOR_REGS   `LUL_DUT.u_regfile
`define LUL_BACKDOOR_TABLE  `LUL_DUT.u_road_builder.g_table
`define LUL_BACKDOOR_ROAD(r) r: for (int c = 0; c < 3; c++) `LUL_BACKDOOR_TABLE[r].u_entry.copy_q[c] = entry;

  // CRC_EXPECTED above the 8 bits of SCRUB_INTERVAL in each copy of the
  // guarded configuration, and its parity bit FieldCrc above the fields
  localparam int BackdoorCrcBit   = 8;
  localparam int BackdoorFieldCrc = 5;

  // generate indices must be constants, so the road table and the counters
  // are read through one view per entry and written by one case item each
  lul_road_t   backdoor_road   [Roads][3];
  logic [15:0] backdoor_counter[LoadCounters];

  for (genvar r = 0; r < Roads; r++) begin : g_backdoor_road
    for (genvar c = 0; c < 3; c++) begin : g_copy
      assign backdoor_road[r][c] = `LUL_BACKDOOR_TABLE[r].u_entry.copy_q[c];
    end
  end

  for (genvar i = 0; i < LoadCounters; i++) begin : g_backdoor_counter
    assign backdoor_counter[i] = `LUL_BACKDOOR_REGS.g_counter[i].count_q;
  end

  // The bank pointer moves outside a check here, which the parameter store
  // asserts against, so its assertions rest until two edges have passed.
  int backdoor_quiet = 0;

  always @(negedge vif.clk) begin
    if (backdoor_quiet > 0) begin
      backdoor_quiet--;
      if (backdoor_quiet == 0) $asserton(0, `LUL_BACKDOOR_STORE);
    end
  end

  function automatic void backdoor_load(bit bank, logic [CodeBits-1:0] code[BankWords],
                                        bit [15:0] crc);
    $assertoff(0, `LUL_BACKDOOR_STORE);
    backdoor_quiet = 3;
    for (int w = 0; w < BankWords; w++) `LUL_BACKDOOR_STORE.bank_q[bank][w] = code[w];
    `LUL_BACKDOOR_STORE.crc_expected_q = crc;
    `LUL_BACKDOOR_STORE.crc_q          = crc;
    `LUL_BACKDOOR_STORE.check_double_q = 1'b0;
    // check state after the last word: not checking, nothing to issue, word
    // one past the bank; pointer valid at the checked bank
    for (int c = 0; c < 3; c++) begin
      `LUL_BACKDOOR_STORE.u_check_state.copy_q[c] = {2'b00, WordAddrWidth'(BankWords)};
      `LUL_BACKDOOR_STORE.u_bank_state.copy_q[c]  = {1'b1, bank};
    end
    for (int c = 0; c < 3; c++) begin
      `LUL_BACKDOOR_REGS.u_guarded.copy_q[c][BackdoorCrcBit+:16] = crc;
      `LUL_BACKDOOR_REGS.u_guarded.copy_q[c][$bits(`LUL_BACKDOOR_REGS.guarded_q)+BackdoorFieldCrc] = ^crc;
    end
    `LUL_BACKDOOR_REGS.crc_stage_q = crc[7:0];
  endfunction

  function automatic void backdoor_write_road(int index, lul_road_t entry);
    case (index)
      `LUL_BACKDOOR_ROAD(0) `LUL_BACKDOOR_ROAD(1) `LUL_BACKDOOR_ROAD(2) `LUL_BACKDOOR_ROAD(3) `LUL_BACKDOOR_ROAD(4) `LUL_BACKDOOR_ROAD(5) `LUL_BACKDOOR_ROAD(6) `LUL_BACKDOOR_ROAD(7)
      `LUL_BACKDOOR_ROAD(8) `LUL_BACKDOOR_ROAD(9) `LUL_BACKDOOR_ROAD(10) `LUL_BACKDOOR_ROAD(11) `LUL_BACKDOOR_ROAD(12) `LUL_BACKDOOR_ROAD(13) `LUL_BACKDOOR_ROAD(14) `LUL_BACKDOOR_ROAD(15)
      `LUL_BACKDOOR_ROAD(16) `LUL_BACKDOOR_ROAD(17) `LUL_BACKDOOR_ROAD(18) `LUL_BACKDOOR_ROAD(19) `LUL_BACKDOOR_ROAD(20) `LUL_BACKDOOR_ROAD(21) `LUL_BACKDOOR_ROAD(22) `LUL_BACKDOOR_ROAD(23)
      `LUL_BACKDOOR_ROAD(24) `LUL_BACKDOOR_ROAD(25) `LUL_BACKDOOR_ROAD(26) `LUL_BACKDOOR_ROAD(27) `LUL_BACKDOOR_ROAD(28) `LUL_BACKDOOR_ROAD(29) `LUL_BACKDOOR_ROAD(30) `LUL_BACKDOOR_ROAD(31)
      `LUL_BACKDOOR_ROAD(32) `LUL_BACKDOOR_ROAD(33) `LUL_BACKDOOR_ROAD(34) `LUL_BACKDOOR_ROAD(35) `LUL_BACKDOOR_ROAD(36) `LUL_BACKDOOR_ROAD(37) `LUL_BACKDOOR_ROAD(38) `LUL_BACKDOOR_ROAD(39)
      `LUL_BACKDOOR_ROAD(40) `LUL_BACKDOOR_ROAD(41) `LUL_BACKDOOR_ROAD(42) `LUL_BACKDOOR_ROAD(43) `LUL_BACKDOOR_ROAD(44) `LUL_BACKDOOR_ROAD(45) `LUL_BACKDOOR_ROAD(46) `LUL_BACKDOOR_ROAD(47)
      `LUL_BACKDOOR_ROAD(48) `LUL_BACKDOOR_ROAD(49) `LUL_BACKDOOR_ROAD(50) `LUL_BACKDOOR_ROAD(51) `LUL_BACKDOOR_ROAD(52) `LUL_BACKDOOR_ROAD(53) `LUL_BACKDOOR_ROAD(54) `LUL_BACKDOOR_ROAD(55)
      `LUL_BACKDOOR_ROAD(56) `LUL_BACKDOOR_ROAD(57) `LUL_BACKDOOR_ROAD(58) `LUL_BACKDOOR_ROAD(59) `LUL_BACKDOOR_ROAD(60) `LUL_BACKDOOR_ROAD(61) `LUL_BACKDOOR_ROAD(62) `LUL_BACKDOOR_ROAD(63)
      default: ;
    endcase
    `LUL_BACKDOOR_REGS.road_base_q       = entry.base;
    `LUL_BACKDOOR_REGS.road_slope_q      = entry.slope;
    `LUL_BACKDOOR_REGS.road_half_width_q = entry.half_width;
    `LUL_BACKDOOR_REGS.road_write_q      = '{valid: 1'b0, index: RoadWidth'(index), entry: entry};
  endfunction

  // Requests of the environment are served at the next falling edge by a
  // process of this module, because Verilator refuses a deposit into a
  // design register from a class method.
  bit                  backdoor_load_pending = 1'b0;
  bit                  backdoor_load_bank;
  logic [CodeBits-1:0] backdoor_load_code [BankWords];
  bit   [        15:0] backdoor_load_crc;
  int                  backdoor_road_index = -1;
  lul_road_t           backdoor_road_entry;

  always @(negedge vif.clk) begin
    if (backdoor_load_pending)
      backdoor_load(backdoor_load_bank, backdoor_load_code, backdoor_load_crc);
    if (backdoor_road_index >= 0) backdoor_write_road(backdoor_road_index, backdoor_road_entry);
    backdoor_load_pending = 1'b0;
    backdoor_road_index   = -1;
  end

  function automatic void backdoor_peek(output lul_load_state_t state);
    for (int b = 0; b < 2; b++)
      for (int w = 0; w < BankWords; w++) state.bank[b][w] = `LUL_BACKDOOR_STORE.bank_q[b][w];
    for (int c = 0; c < 3; c++) begin
      state.check[c]      = `LUL_BACKDOOR_STORE.u_check_state.copy_q[c];
      state.bank_state[c] = `LUL_BACKDOOR_STORE.u_bank_state.copy_q[c];
    end
    state.crc_expected   = `LUL_BACKDOOR_STORE.crc_expected_q;
    state.crc            = `LUL_BACKDOOR_STORE.crc_q;
    state.check_double   = `LUL_BACKDOOR_STORE.check_double_q;
    for (int c = 0; c < 3; c++) begin
      state.reg_crc[c] = `LUL_BACKDOOR_REGS.u_guarded.copy_q[c][BackdoorCrcBit+:16];
      state.reg_crc_parity[c] =
          `LUL_BACKDOOR_REGS.u_guarded.copy_q[c][$bits(`LUL_BACKDOOR_REGS.guarded_q)+BackdoorFieldCrc];
    end
    state.reg_crc_stage  = `LUL_BACKDOOR_REGS.crc_stage_q;
    state.status         = `LUL_BACKDOOR_REGS.status_q;
    foreach (state.counter[i]) state.counter[i] = backdoor_counter[i];
    foreach (state.road[r, c]) state.road[r][c] = backdoor_road[r][c];
  endfunction

  class backdoor_hooks extends lul_backdoor;
    virtual function void load(bit bank, logic [CodeBits-1:0] code[BankWords], bit [15:0] crc);
      backdoor_load_bank    = bank;
      backdoor_load_code    = code;
      backdoor_load_crc     = crc;
      backdoor_load_pending = 1'b1;
    endfunction

    virtual function void road(int index, lul_road_t entry);
      backdoor_road_index = index;
      backdoor_road_entry = entry;
    endfunction

    virtual function bit busy();
      return backdoor_load_pending || backdoor_road_index >= 0;
    endfunction

    virtual function void peek(output lul_load_state_t state);
      backdoor_peek(state);
    endfunction
  endclass

  initial begin
    static backdoor_hooks hooks = new();
    lul_backdoor::hook = hooks;
  end

`undef LUL_BACKDOOR_ROAD
`endif

endmodule
