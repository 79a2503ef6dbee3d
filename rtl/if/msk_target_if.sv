// Allocated targets, one full vector per control period

interface msk_target_if #(
    parameter int unsigned NUM_CORES = 64
);
  import msk_pkg::*;

  logic valid;
  level_t [NUM_CORES-1:0] level;
  power_t [NUM_CORES-1:0] budget;
  limit_e [NUM_CORES-1:0] reason;

  modport allocator(output valid, output level, output budget, output reason);

  modport consumer(input valid, input level, input budget, input reason);
endinterface
