// Ramp limiter state

interface msk_rampstat_if #(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
);
  import msk_pkg::*;

  // Per core, a request of any class waits for its grant
  logic [NUM_CORES-1:0] hold;

  // Per rail
  logic [NUM_RAILS-1:0][RAMP_WAIT_W-1:0] waiting;
  timer_t [NUM_RAILS-1:0] longest_wait;
  logic [NUM_RAILS-1:0][RAMP_CONC_W-1:0] active;
  rail_current_t [NUM_RAILS-1:0] tokens;

  modport limiter(output hold, output waiting, output longest_wait, output active, output tokens);

  modport consumer(input hold, input waiting, input longest_wait, input active, input tokens);
endinterface
