// Idle state of every core

interface msk_idle_if #(
    parameter int unsigned NUM_CORES = 64
);
  import msk_pkg::*;

  idle_state_e [NUM_CORES-1:0] state;
  logic [NUM_CORES-1:0] powered;
  logic [NUM_CORES-1:0] waking;

  modport idle(output state, output powered, output waking);

  modport consumer(input state, input powered, input waking);
endinterface
