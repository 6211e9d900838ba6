// ============================================================================
// lul_sequencer_bound_pkg.sv : retire and step bounds of the sequencer
// ============================================================================

package lul_sequencer_bound_pkg;
  import lul_pkg::*;

  // schedule of a step
  localparam int unsigned ChunkCycles  = Units;
  localparam int unsigned VerdictDelay = 5;
  localparam int unsigned RecordDelay  = 2;

  // A finished road waits at most one cycle with the output port ready, while the other slot's
  // retire on show is taken.
  localparam int unsigned RetireWait = 1;

  // cycles from a load or a commit to the next commit of the same road
  function automatic int unsigned step_bound(lul_cfg_t cfg);
    int unsigned first_passes;
    first_passes = (cfg.copies > 1) ? 1 : 2;
    return RecordDelay + (first_passes + 1) * 2 * ChunkCycles + 2 * VerdictDelay;
  endfunction

  // cycles from the last commit of a road to its release
  function automatic int unsigned end_bound(lul_cfg_t cfg);
    return step_bound(cfg) + RetireWait + 1;
  endfunction
endpackage
