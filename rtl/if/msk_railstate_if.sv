// Rail model outputs

interface msk_railstate_if #(
    parameter int unsigned NUM_RAILS = 8
);
  import msk_pkg::*;

  logic [NUM_RAILS-1:0] valid;
  vrail_t [NUM_RAILS-1:0] voltage;
  logic signed [VRAIL_W:0] droop[NUM_RAILS];

  modport model(output valid, output voltage, output droop);

  modport consumer(input valid, input voltage, input droop);
endinterface
