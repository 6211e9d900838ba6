// ============================================================================
// lul_upset_hook.sv : bit flips of the upset campaign
// ============================================================================

module lul_upset_hook (
    input logic clk
);
  import lul_tb_campaign_pkg::*;

`ifdef LUL_UPSET_SITES
`include "lul_upset_count.svh"
`else
  localparam int UpsetSites = 0;
`endif

  // The flip is a deposit 1 ns after the falling edge and holds until the
  // design writes the variable again. A clock-gate latch so flipped keeps its
  // value into the next high phase unless its enable changes first, which
  // models an upset while the latch is closed.
  task automatic flip(int site, int position);
`ifdef LUL_UPSET_SITES
    case (site)
`include "lul_upset_flip.svh"
      default: upset_refused = 1'b1;
    endcase
`else
    upset_refused = 1'b1;
`endif
  endtask

  function automatic int site_bits(int site);
`ifdef LUL_UPSET_SITES
    case (site)
`include "lul_upset_bits.svh"
      default: return -1;
    endcase
`else
    return -1;
`endif
  endfunction

  always @(negedge clk) begin
    if (upset_pending) begin
      #1;
      flip(upset_site, upset_bit);
      upset_pending = 1'b0;
    end
  end

  // width of every site as the simulator sees it
  initial begin
    site_count = UpsetSites;
    for (int site = 0; site < UpsetSites; site++) site_width.push_back(site_bits(site));
    sites_ready = 1'b1;
  end

endmodule
