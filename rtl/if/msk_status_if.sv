// Status events to the register block

interface msk_status_if #(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
);
  import msk_pkg::*;

  // Thermal events, one-cycle pulses
  logic [NUM_CORES-1:0] trip_set;
  logic critical_set;
  logic ext_hot_set;

  // Sequencer faults, held until cleared through the configuration
  logic [NUM_RAILS-1:0] vreg_timeout;
  logic [NUM_RAILS-1:0] vreg_stray;
  logic [NUM_CORES-1:0] clk_timeout;
  logic [NUM_CORES-1:0] clk_stray;

  // Rail model overflow, one-cycle pulses
  logic [NUM_RAILS-1:0] rm_overflow_set;

  // Droop response, a one-cycle pulse on each rise of clock stretch
  logic [NUM_CORES-1:0] droop_set;

  // Idle handshake faults, held until cleared through the configuration
  logic [NUM_CORES-1:0] idle_fault;

  // Period strobes
  logic period_tick;
  logic targets_valid;

  modport regs(
      input trip_set,
      input critical_set,
      input ext_hot_set,
      input vreg_timeout,
      input vreg_stray,
      input clk_timeout,
      input clk_stray,
      input period_tick,
      input targets_valid,
      input rm_overflow_set,
      input droop_set,
      input idle_fault
  );

  modport therm(output trip_set, output critical_set, output ext_hot_set);

  modport seq(output vreg_timeout, output vreg_stray, output clk_timeout, output clk_stray);

  modport cap(output period_tick);

  modport alloc(output targets_valid);

  modport rail(output rm_overflow_set);

  modport droop(output droop_set);

  modport idle(output idle_fault);
endinterface
