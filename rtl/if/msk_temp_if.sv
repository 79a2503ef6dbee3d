// Filtered temperatures and thermal events

interface msk_temp_if #(
    parameter int unsigned NUM_CORES = 64
);
  import msk_pkg::*;

  temp_t [NUM_CORES-1:0] temp;
  logic [NUM_CORES-1:0] trip;
  logic ext_hot;
  logic critical;

  modport thermal(output temp, output trip, output ext_hot, output critical);

  modport consumer(input temp, input trip, input ext_hot, input critical);
endinterface
