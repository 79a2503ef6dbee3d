// Per-core level cap from one source

interface msk_cap_if #(
    parameter int unsigned NUM_CORES = 64
);
  import msk_pkg::*;

  level_t [NUM_CORES-1:0] cap;

  modport source(output cap);

  modport consumer(input cap);
endinterface
