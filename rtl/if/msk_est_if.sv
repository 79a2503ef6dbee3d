// Estimate result bank

interface msk_est_if #(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
);
  import msk_pkg::*;

  // Window strobes
  logic window_close;
  logic window_done;

  // Committed bank
  activity_t [NUM_CORES-1:0] activity;
  activity_t [NUM_CORES-1:0] act_unit;
  freq_t [NUM_CORES-1:0] favg;
  power_t [NUM_CORES-1:0] leakage;
  power_t [NUM_CORES-1:0] power;
  current_t [NUM_CORES-1:0] current;
  level_t [NUM_CORES-1:0] level;
  logic [NUM_CORES-1:0] gated;
  rail_power_t [NUM_RAILS-1:0] rail_power;
  rail_current_t [NUM_RAILS-1:0] rail_current;
  vrail_t [NUM_RAILS-1:0] rail_vavg;
  scale_t [NUM_RAILS-1:0] rail_scale;
  recip_t [NUM_RAILS-1:0] rail_recip;
  pkg_power_t pkg_power;

  modport producer(
      output window_close,
      output window_done,
      output activity,
      output act_unit,
      output favg,
      output leakage,
      output power,
      output current,
      output level,
      output gated,
      output rail_power,
      output rail_current,
      output rail_vavg,
      output rail_scale,
      output rail_recip,
      output pkg_power
  );

  modport consumer(
      input window_close,
      input window_done,
      input activity,
      input act_unit,
      input favg,
      input leakage,
      input power,
      input current,
      input level,
      input gated,
      input rail_power,
      input rail_current,
      input rail_vavg,
      input rail_scale,
      input rail_recip,
      input pkg_power
  );
endinterface
