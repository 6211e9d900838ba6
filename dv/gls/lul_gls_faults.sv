// ============================================================================
// lul_gls_faults.sv : upset hooks of the testbench on a netlist
// ============================================================================

// A flop is upset by forcing its state net to the inverted value until the
// next rising edge at its own clock pin, then releasing it. The flop loads
// what the logic computes from the upset value at that edge, as a struck
// flop would, so a flop on a hold path keeps the upset until it is written.
module lul_gls_faults
  import lul_pkg::*;
  import lul_tb_pkg::*;
(
    lul_tb_if vif
);

`include "gls_sites.svh"

  // --------------------------------------------------------------------------
  // Site table
  // --------------------------------------------------------------------------

  int site_of[string];

  function automatic string key(int target, int copy, int index, int bit_number);
    return $sformatf("%0d %0d %0d %0d", target, copy, index, bit_number);
  endfunction

  function automatic void add_site(int target, int copy, int index, int bit_number, int site);
    site_of[key(target, copy, index, bit_number)] = site;
  endfunction

  function automatic int find_site(int target, int copy, int index, int bit_number);
    string name = key(target, copy, index, bit_number);
    if (!site_of.exists(name)) begin
      $error("no netlist flop for target %0d copy %0d index %0d bit %0d", target, copy, index,
             bit_number);
      $fatal(1, "upset site missing");
    end
    return site_of[name];
  endfunction

  function automatic logic [7:0] lane_weight(int copy, int lane);
    logic [7:0] value;
    for (int b = 0; b < 8; b++) value[b] = site_value(find_site(FtLaneWeight, copy, lane, b));
    return value;
  endfunction

  function automatic logic multiply_valid(int copy);
`ifdef LUL_ENDCAP
    return `GLS_MUL_VALID0;
`else
    return copy == 0 ? `GLS_MUL_VALID0 : `GLS_MUL_VALID1;
`endif
  endfunction

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  longint     cycle = 0;
  bit         armed    [4];
  bit         done     [4];
  int         countdown[4];
  logic [7:0] last     [4];

  always @(posedge vif.clk) cycle++;

  task automatic flip(int ch, int index);
    int target = vif.fault_target[ch];
    int copy   = vif.fault_copy[ch];
    int site   = find_site(target, copy, index, vif.fault_bit[ch]);
    int second = -1;
    if (vif.fault_bit2[ch] >= 0) second = find_site(target, copy, index, vif.fault_bit2[ch]);
    $display("NOTE    [hook cycle %0d] netlist upset of target %0d copy %0d entry %0d bits %0d %0d",
             cycle, target, copy, index, vif.fault_bit[ch], vif.fault_bit2[ch]);
    done[ch] = 1'b1;
    vif.fault_count[ch]++;
    fork
      automatic int first_site = site;
      flip_site(first_site);
    join_none
    if (second >= 0)
      fork
        automatic int second_site = second;
        flip_site(second_site);
      join_none
  endtask

  // Only what a netlist can show is served. The filters on pass, head and
  // unit read RTL tags, so a request that sets one stops the test.
  task automatic serve(int ch);
    int         target = vif.fault_target[ch];
    int         mode = vif.fault_mode[ch];
    logic [7:0] now;

    if (vif.fault_request[ch] !== 1'b1) begin
      armed[ch] = 1'b0;
      return;
    end
    if (!armed[ch]) begin
      armed[ch]     = 1'b1;
      done[ch]      = 1'b0;
      countdown[ch] = -1;
      if (!(mode == FmNow || (mode == FmLoad && target == FtLaneWeight)) ||
          vif.fault_pass[ch] >= 0 || vif.fault_head[ch] >= 0 || vif.fault_unit[ch] >= 0)
        $fatal(1, "netlist hooks take no target %0d in mode %0d with filters %0d %0d %0d", target,
               mode, vif.fault_pass[ch], vif.fault_head[ch], vif.fault_unit[ch]);
      if (mode == FmLoad) begin
        last[ch] = lane_weight(vif.fault_copy[ch], vif.fault_index[ch]);
        return;
      end
    end
    if (done[ch]) return;

    if (mode == FmNow) flip(ch, vif.fault_index[ch]);
    else begin
      now = lane_weight(vif.fault_copy[ch], vif.fault_index[ch]);
      if (countdown[ch] < 0 && now !== last[ch] && multiply_valid(vif.fault_copy[ch]) === 1'b1)
        countdown[ch] = vif.fault_delay[ch];
      last[ch] = now;
      if (countdown[ch] == 0) flip(ch, vif.fault_index[ch]);
      else if (countdown[ch] > 0) countdown[ch]--;
    end
  endtask

  initial begin
    add_sites();
    foreach (vif.fault_count[ch]) begin
      vif.fault_request[ch] = 1'b0;
      vif.fault_count[ch]   = 0;
    end
    $display("NOTE    %0d netlist upset sites", site_of.num());
  end

  always @(negedge vif.clk) begin
    for (int ch = 0; ch < 4; ch++) serve(ch);
  end

  // Parameter code words, every bit of the mask
  int site;
  always @(negedge vif.clk) begin
    if (vif.inject_request === 1'b1) begin
      for (int b = 0; b < CodeBits; b++) begin
        if (vif.inject_mask[b]) begin
          site = find_site(FtParamWord, int'(vif.inject_bank), int'(vif.inject_word), b);
          $display("NOTE    [hook cycle %0d] netlist upset of bank %0d word %0d bit %0d", cycle,
                   vif.inject_bank, vif.inject_word, b);
          fork
            automatic int word_site = site;
            flip_site(word_site);
          join_none
        end
      end
    end
  end

  // reset-synchronizer and gate-latch upsets have no netlist hook
  always @(negedge vif.clk) begin
    if (vif.upset_request === 1'b1) $fatal(1, "netlist hooks take no reset-synchronizer upset");
  end

endmodule

bind tb_top lul_gls_faults u_gls_faults (.vif(vif));
