// Allocator pass kinds and level helpers

package msk_alloc_pkg;
  import msk_pkg::*;

  localparam int unsigned ALLOC_STEP_W = 8;

  // Sequencer states
  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PREP,
    ST_PRED,
    ST_PRED_SUM,
    ST_DEMAND,
    ST_START,
    ST_FLOOR,
    ST_SHARE,
    ST_OWN_COARSE,
    ST_OWN_FINE,
    ST_VOLT,
    ST_RAIL_COARSE,
    ST_RAIL_FINE,
    ST_FINAL,
    ST_FILL,
    ST_TRIM,
    ST_OUT
  } state_e;

  // Pass kinds carried with each price
  typedef enum logic [3:0] {
    PASS_FLOOR,
    PASS_OWN_COARSE,
    PASS_OWN_FINE,
    PASS_RAIL_COARSE,
    PASS_RAIL_FINE,
    PASS_FINAL,
    PASS_TRIM,
    PASS_PRED,
    PASS_DEMAND_FIRST,
    PASS_DEMAND_SECOND,
    PASS_RAIL_COARSE_LOW,
    PASS_RAIL_FINE_LOW
  } pass_e;

  typedef logic [NUM_LEVELS-1:0] reach_t;

  // Bit k is set when the level is at least k
  function automatic reach_t reach_of(level_t value);
    reach_t reach;
    for (int k = 0; k < NUM_LEVELS; k++) reach[k] = value >= level_t'(k);
    return reach;
  endfunction

  // Top level of a reach code. An OR of reach codes gives a maximum and an
  // AND a minimum, with no chain of compares.
  function automatic level_t top_of(reach_t reach);
    level_t top = '0;
    for (int k = 1; k < NUM_LEVELS; k++) begin
      if (reach[k]) top = level_t'(k);
    end
    return top;
  endfunction

endpackage
