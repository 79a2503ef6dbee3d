// Operating state published by the sequencer

interface msk_opstate_if #(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
);
  import msk_pkg::*;

  // Per core
  level_t [NUM_CORES-1:0] level;
  level_t [NUM_CORES-1:0] ceiling;
  level_t [NUM_CORES-1:0] committed;
  logic [NUM_CORES-1:0] core_fault;
  logic [NUM_CORES-1:0] clk_fresh;

  // Per rail
  vcode_t [NUM_RAILS-1:0] setpoint;
  vcode_t [NUM_RAILS-1:0] vfloor;
  vrail_t [NUM_RAILS-1:0] vforce;
  logic [NUM_RAILS-1:0] rail_fault;

  // Sequencer state
  logic init_done;

  modport sequencer(
      output level,
      output ceiling,
      output committed,
      output core_fault,
      output clk_fresh,
      output setpoint,
      output vfloor,
      output vforce,
      output rail_fault,
      output init_done
  );

  modport consumer(
      input level,
      input ceiling,
      input committed,
      input core_fault,
      input clk_fresh,
      input setpoint,
      input vfloor,
      input vforce,
      input rail_fault,
      input init_done
  );
endinterface
