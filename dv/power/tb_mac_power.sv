// ============================================================================
// tb_mac_power.sv : MAC array power run on generated roads
// ============================================================================

module tb_mac_power;
  import lul_pkg::*;

  // ==========================================================================
  // Clock, parameters and operands
  // ==========================================================================

  localparam int Warmup = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #6.25 clk = !clk;

  logic [7:0] image[ParamBytes];
  logic [RowDataBits-1:0] rows[ParamRows];

  typedef struct {
    int         slot;
    bit         head;
    lul_x_vec_t x;
    lul_h_vec_t h;
  } bundle_t;

  bundle_t bundles[$];

  function automatic void read_inputs();
    string   path;
    int      file;
    bundle_t bundle;
    int      values[12];
    if (!$value$plusargs("WEIGHTS=%s", path)) $fatal(1, "no +WEIGHTS");
    $readmemh(path, image);
    for (int r = 0; r < ParamRows; r++) begin
      rows[r] = '0;
      for (int b = 0; b < 56; b++) begin
        if (r * 56 + b < ParamBytes) rows[r][8*b+:8] = image[r*56+b];
      end
    end
    if (!$value$plusargs("OPERANDS=%s", path)) $fatal(1, "no +OPERANDS");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(file, "%d %d %h %h %h %h %h %h %h %h %h %h %h %h", bundle.slot, bundle.head,
                   values[0], values[1], values[2], values[3], values[4], values[5], values[6],
                   values[7], values[8], values[9], values[10], values[11]) == 14) begin
      for (int k = 0; k < InputsX; k++) bundle.x[k] = ActWidth'(values[k]);
      for (int u = 0; u < Units; u++) bundle.h[u] = ActWidth'(values[InputsX+u]);
      bundles.push_back(bundle);
    end
    $fclose(file);
    if (bundles.size() == 0) $fatal(1, "no bundles in %s", path);
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

  lul_issue_t                  issue;
  lul_x_vec_t                  x_vec;
  lul_h_vec_t     [Slots-1:0]  h_committed;
  lul_fetch_req_t              fetch_req;
  lul_fetch_rsp_t              fetch_rsp;
  lul_issue_t                  sums_next;
  lul_sums_t                   sums;

  lul_mac_array u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .refresh_i    (1'b0),
      .issue_i      (issue),
      .x_i          (x_vec),
      .h_committed_i(h_committed),
      .h_latest_i   (h_committed),
      .fetch_o      (fetch_req),
      .fetch_i      (fetch_rsp),
      .sums_next_o  (sums_next),
      .sums_o       (sums)
  );

  // The bank output follows the row address of an issue and holds otherwise.
  always_comb begin
    fetch_rsp.corrected = 1'b0;
    fetch_rsp.error     = 1'b0;
  end

  always @(fetch_req) begin
    if (fetch_req.valid === 1'b1) fetch_rsp.data = rows[fetch_req.row];
  end

  // ==========================================================================
  // Issues and window
  // ==========================================================================

  longint unsigned checksum = 0;
  int unsigned     issues = 0;
  int unsigned     cycle = 0;
  realtime         opened;

  always @(posedge clk) begin
    cycle++;
    if (sums.valid === 1'b1) checksum = {checksum[62:0], checksum[63]} ^ 64'(sums.gate);
  end

  task automatic issue_bundle(bundle_t bundle);
    int count = bundle.head ? 1 : Units;
    for (int u = 0; u < count; u++) begin
      @(negedge clk);
      if (u == 0) begin
        x_vec = bundle.x;
        h_committed[bundle.slot] = bundle.h;
      end
      issue                = '0;
      issue.valid          = 1'b1;
      issue.tag.slot       = 1'(bundle.slot);
      issue.tag.unit       = UnitWidth'(u);
      issue.tag.head       = bundle.head;
      issue.tag.step_first = (u == 0);
      issue.tag.h_src      = HSrcCommitted;
      issues++;
    end
  endtask

  initial begin
    string vcd;
    read_inputs();
    issue       = '0;
    x_vec       = '0;
    h_committed = '0;
    fetch_rsp.data = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int b = 0; b < bundles.size(); b++) begin
      if (b == Warmup) begin
        if ($value$plusargs("VCD=%s", vcd)) begin
          $dumpfile(vcd);
          $dumpvars(0, u_dut);
        end
        opened = $realtime;
        issues = 0;
        cycle  = 0;
      end
      issue_bundle(bundles[b]);
    end
    @(negedge clk);
    issue = '0;
    repeat (4) @(negedge clk);
    $dumpoff;
    $display("POWER window of %0.1f ns, %0d cycles, %0d issues", $realtime - opened, cycle, issues);
    $display("CHECKSUM %016x", checksum);
    $finish;
  end

endmodule
