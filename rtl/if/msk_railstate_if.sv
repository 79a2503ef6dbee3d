// Rail model outputs

interface msk_railstate_if #(
    parameter int unsigned NUM_RAILS = 8
);
  import msk_pkg::*;

  // Per rail, each refreshed once per 8-cycle step
  logic [NUM_RAILS-1:0] valid;
  vrail_t [NUM_RAILS-1:0] voltage;
  vdiff_t [NUM_RAILS-1:0] droop;
  vdiff_t [NUM_RAILS-1:0] margin;

  // Coefficient apply requested and not yet taken
  logic apply_pending;

  modport model(output valid, output voltage, output droop, output margin, output apply_pending);

  modport consumer(input valid, input voltage, input droop, input margin, input apply_pending);
endinterface
