// Ramp request and grant from one requester class

interface msk_ramp_if #(
    parameter int unsigned NUM_CORES = 64
);
  import msk_pkg::*;

  // Held until granted; full charges the whole step of to_level (a wake or a throttle release)
  logic   [NUM_CORES-1:0] req;
  level_t [NUM_CORES-1:0] from_level;
  level_t [NUM_CORES-1:0] to_level;
  logic   [NUM_CORES-1:0] full;

  // One-cycle pulse, the request drops in the next cycle
  logic   [NUM_CORES-1:0] grant;

  modport requester(output req, output from_level, output to_level, output full, input grant);

  modport limiter(input req, input from_level, input to_level, input full, output grant);
endinterface
