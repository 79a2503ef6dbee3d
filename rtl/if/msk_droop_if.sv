// Droop response state per core

interface msk_droop_if #(
    parameter int unsigned NUM_CORES = 64
);
  import msk_pkg::*;

  // Copies of the clk_stretch and issue_throttle outputs
  logic [NUM_CORES-1:0] stretch;
  logic [NUM_CORES-1:0] throttle;

  // No voltage decrease on the core's rail while set
  logic [NUM_CORES-1:0] hold;

  // Stretch, throttle or a droop cap below the top level
  logic [NUM_CORES-1:0] active;

  // Escalation steps since reset, saturating
  logic [NUM_CORES-1:0][ESCALATION_W-1:0] escalations;

  modport droop(output stretch, output throttle, output hold, output active, output escalations);

  modport consumer(input stretch, input throttle, input hold, input active, input escalations);
endinterface
