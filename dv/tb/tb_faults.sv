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
`define LUL_ROAD_ENTRY  `LUL_DUT.u_road_builder.g_table[7].entry_q
`define LUL_CONFIG      `LUL_DUT.u_regfile.guarded_q
`define LUL_REFRESH     `LUL_DUT.refresh_count_q
`define LUL_RESET_SYNC  `LUL_DUT.u_reset_sync
`define LUL_GATE_ROAD   `LUL_DUT.u_road_builder.u_clock_gate.enable_q
`define LUL_GATE_BANK0  `LUL_DUT.u_param_store.g_bank[0].u_bank_clock_gate.enable_q
`define LUL_GATE_BANK1  `LUL_DUT.u_param_store.g_bank[1].u_bank_clock_gate.enable_q
`define LUL_GATE_MAC0   `LUL_MAC0.u_root_gate.enable_q
`define LUL_GATE_MAC1   `LUL_MAC1.u_root_gate.enable_q
`define LUL_GATE_ACT0   `LUL_ACT0.u_root_gate.enable_q
`define LUL_GATE_ACT1   `LUL_ACT1.u_root_gate.enable_q
`define LUL_HEAD_FLAGS  `LUL_LAYER.u_head_flags.copy_q
`define LUL_ROAD_BUSY   `LUL_DUT.u_road_builder.u_buffers.copy_q
`define LUL_LANES0      `LUL_MAC0.input_activation_q
`define LUL_LANES1      `LUL_MAC1.input_activation_q
`define LUL_LATE0       `LUL_MAC0.u_stage_valid
`define LUL_LATE1       `LUL_MAC1.u_stage_valid
`define LUL_TMR_COUNTER `LUL_DUT.u_ingest.u_counter
`define LUL_TMR_BUSY    `LUL_DUT.u_candidate_queue.u_busy
`define LUL_TMR_SLOT0   `LUL_SLOT0.u_control
`define LUL_TMR_SLOT1   `LUL_SLOT1.u_control

module tb_faults
  import lul_pkg::*;
  import lul_tb_pkg::*;
(
    lul_tb_if vif
);

  typedef logic [1023:0] vector_t;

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
      FtRoadEntry: return vector_t'(`LUL_ROAD_ENTRY);
      FtConfig:    return vector_t'(`LUL_CONFIG);
      FtHeadFlags: return vector_t'(`LUL_HEAD_FLAGS[copy]);
      FtBuilderBusy: return vector_t'(`LUL_ROAD_BUSY[copy]);
`ifdef LUL_ENDCAP
      FtLaneInput: return vector_t'(`LUL_LANES0[index]);
`else
      FtLaneInput:
      return copy == 0 ? vector_t'(`LUL_LANES0[index]) : vector_t'(`LUL_LANES1[index]);
`endif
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
      FtEventHit:  `LUL_EVENT[index] = value[$bits(lul_event_t)-1:0];
      FtHeader:    `LUL_HEADER[index] = value[$bits(lul_header_t)-1:0];
      FtRecord:    `LUL_RECORDS[index] = value[$bits(lul_record_word_t)-1:0];
      FtOutQueue:  `LUL_OUT_QUEUE.storage_q[index] = value[$bits(`LUL_OUT_QUEUE.storage_q[0])-1:0];
      FtRoadEntry: `LUL_ROAD_ENTRY = value[$bits(lul_road_t)-1:0];
      FtConfig:    `LUL_CONFIG = value[$bits(`LUL_CONFIG)-1:0];
      FtHeadFlags: `LUL_HEAD_FLAGS[copy] = value[$bits(`LUL_HEAD_FLAGS[0])-1:0];
      FtBuilderBusy: `LUL_ROAD_BUSY[copy] = value[$bits(`LUL_ROAD_BUSY[0])-1:0];
`ifdef LUL_ENDCAP
      FtLaneInput: `LUL_LANES0[index] = value[$bits(`LUL_LANES0[0])-1:0];
`else
      FtLaneInput:
      if (copy == 0) `LUL_LANES0[index] = value[$bits(`LUL_LANES0[0])-1:0];
      else `LUL_LANES1[index] = value[$bits(`LUL_LANES1[0])-1:0];
`endif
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
        if (`LUL_EVENT[b].crossing == value[CrossingWidth-1:0] && `LUL_EVENT[b].mask != '0) return b;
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
  // states and the head flags load in most cycles, so that check is switched
  // off in the upset register until two edges have passed.
  int quiet_cycles = 0;

  always @(negedge vif.clk) begin
    if (quiet_cycles > 0) begin
      quiet_cycles--;
      if (quiet_cycles == 0) begin
        $asserton(0, `LUL_DUT.u_road_builder.u_buffers);
        $asserton(0, `LUL_LAYER.u_head_flags);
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
    poke(target, copy, index, peek(target, copy, index) ^ mask_of(ch));
    $display("NOTE    [hook cycle %0d] upset of target %0d copy %0d entry %0d bits %0d %0d", cycle,
             target, copy, index, vif.fault_bit[ch], vif.fault_bit2[ch]);
    done[ch] = 1'b1;
    vif.fault_count[ch]++;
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
      FmRefresh: if (int'(`LUL_REFRESH) == vif.fault_delay[ch]) flip(ch, index);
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
                         FtCounter, FtBusy, FtHeadFlags, FtBuilderBusy}))
      return 1'bx;
    return peek(target, 0, index) != peek(target, 1, index) ||
        peek(target, 0, index) != peek(target, 2, index);
  endfunction

  // A gate latch is upset while the clock is high and the latch holds, so
  // an enable that goes high gives the gated clock an extra rising edge
  always @(posedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) begin
      if (vif.fault_request[ch] !== 1'b1 || vif.fault_target[ch] != FtGateLatch) continue;
      if (armed[ch]) continue;
      armed[ch] = 1'b1;
      #1;
      case (vif.fault_index[ch])
        0: `LUL_GATE_ROAD = !`LUL_GATE_ROAD;
        1: `LUL_GATE_BANK0 = !`LUL_GATE_BANK0;
        2: `LUL_GATE_BANK1 = !`LUL_GATE_BANK1;
`ifdef LUL_ENDCAP
        3: `LUL_GATE_MAC0 = !`LUL_GATE_MAC0;
        default: `LUL_GATE_ACT0 = !`LUL_GATE_ACT0;
`else
        3:
        if (vif.fault_copy[ch] == 0) `LUL_GATE_MAC0 = !`LUL_GATE_MAC0;
        else `LUL_GATE_MAC1 = !`LUL_GATE_MAC1;
        default:
        if (vif.fault_copy[ch] == 0) `LUL_GATE_ACT0 = !`LUL_GATE_ACT0;
        else `LUL_GATE_ACT1 = !`LUL_GATE_ACT1;
`endif
      endcase
      $display("NOTE    [hook cycle %0d] upset gate latch %0d of copy %0d", cycle,
               vif.fault_index[ch], vif.fault_copy[ch]);
      vif.fault_count[ch]++;
    end
  end

  // the same for the gate of one copy of a TMR register
  bit was_open;
  always @(posedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) begin
      if (vif.fault_request[ch] !== 1'b1 || vif.fault_target[ch] != FtTmrGate) continue;
      if (armed[ch]) continue;
      armed[ch] = 1'b1;
      #1;
      case (vif.fault_index[ch])
        0: was_open = flip_tmr_gate_counter(vif.fault_copy[ch]);
        1: was_open = flip_tmr_gate_busy(vif.fault_copy[ch]);
        2: was_open = flip_tmr_gate_slot0(vif.fault_copy[ch]);
        default: was_open = flip_tmr_gate_slot1(vif.fault_copy[ch]);
      endcase
      $display("NOTE    [hook cycle %0d] upset gate latch of TMR register %0d copy %0d, %s", cycle,
               vif.fault_index[ch], vif.fault_copy[ch], was_open ? "closed early" : "extra edge");
      if (!was_open) vif.gate_edges++;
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

  function automatic bit flip_tmr_gate_busy(int copy);
    bit old;
    case (copy)
      0: begin
        old = `LUL_TMR_BUSY.g_copy[0].u_clock_gate.enable_q;
        `LUL_TMR_BUSY.g_copy[0].u_clock_gate.enable_q = !old;
      end
      1: begin
        old = `LUL_TMR_BUSY.g_copy[1].u_clock_gate.enable_q;
        `LUL_TMR_BUSY.g_copy[1].u_clock_gate.enable_q = !old;
      end
      default: begin
        old = `LUL_TMR_BUSY.g_copy[2].u_clock_gate.enable_q;
        `LUL_TMR_BUSY.g_copy[2].u_clock_gate.enable_q = !old;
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
  endfunction

  // --------------------------------------------------------------------------
  // Views for the tests
  // --------------------------------------------------------------------------

  longint  cycle = 0;
  vector_t watched;

  always @(posedge vif.clk) begin
    cycle++;
    vif.hook_cycle    <= cycle;
    vif.refresh_phase <= int'(`LUL_REFRESH);
    vif.config_view   <= vector_t'(`LUL_CONFIG);
    if (`LUL_ROAD_ENTRY !== vif.road_entry) begin
      vif.road_entry        <= `LUL_ROAD_ENTRY;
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

  function automatic bit gate_wanted(int kind, int slot, int buffer);
    if (kind == GateFlags)
      return slot == 0 ? `LUL_DUT.u_fault_manager.g_slot_flags[0].u_clock_gate_flags.enable_i :
          `LUL_DUT.u_fault_manager.g_slot_flags[1].u_clock_gate_flags.enable_i;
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
      if (hold && slot == 0) force `LUL_DUT.u_fault_manager.g_slot_flags[0].u_clock_gate_flags.enable_q = 1'b0;
      if (hold && slot == 1) force `LUL_DUT.u_fault_manager.g_slot_flags[1].u_clock_gate_flags.enable_q = 1'b0;
      if (!hold && slot == 0) release `LUL_DUT.u_fault_manager.g_slot_flags[0].u_clock_gate_flags.enable_q;
      if (!hold && slot == 1) release `LUL_DUT.u_fault_manager.g_slot_flags[1].u_clock_gate_flags.enable_q;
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
      automatic int kind = vif.fault_target[ch];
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
          if (gate_slot[ch] < 0 && now !== gate_last[ch][s]) begin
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
      hold_gate(vif.fault_target[ch], gate_slot[ch], vif.fault_index[ch], 1'b0);
      gate_held[ch] = 1'b0;
    end
  end

endmodule
