// Power estimator

module msk_power_estimator
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
) (
    input logic clk,
    input logic rst_n,

    input act_t [NUM_CORES-1:0][NUM_EVENTS-1:0] activity,
    input logic [NUM_CORES-1:0] core_clk_en,

    msk_cfg_if.est cfg,
    msk_opstate_if.consumer opstate,
    msk_temp_if.consumer temp,
    msk_idle_if.consumer idle,
    msk_est_if.producer est
);

  localparam int unsigned CORE_IDX_W = $clog2(NUM_CORES);
  localparam int unsigned CORES_PER_LANE = NUM_CORES / NUM_LANES;
  localparam int unsigned LANE_CORE_W = (CORES_PER_LANE > 1) ? $clog2(CORES_PER_LANE) : 1;
  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);
  localparam int unsigned EVENT_IDX_W = (NUM_EVENTS > 1) ? $clog2(NUM_EVENTS) : 1;
  localparam int unsigned UNIT_RECIP_W = 17;
  localparam longint unsigned UNIT_DIVISOR_MIN = 1 << (FREQ_FRAC - 1);
  localparam longint unsigned UNIT_DIVIDEND = 1 << (FREQ_FRAC + FREQ_INV_FRAC);

  // Hold the lanes back until the first core in the pipeline can find its
  // rail's reciprocal. The divider delivers it RECIP_W + 3 cycles after the
  // close, and the pipeline reads it NUM_EVENTS + 8 cycles after the lanes
  // start.
  localparam int unsigned RECIP_READY = RECIP_W + 3;
  localparam int unsigned FIRST_RECIP_READ = NUM_EVENTS + 8;
  localparam int unsigned LANE_DELAY =
      (RECIP_READY > FIRST_RECIP_READ) ? RECIP_READY - FIRST_RECIP_READ : 0;

  // Each lane hands over one result per core and the shared pipeline takes
  // one core per cycle, so a lane must spend at least NUM_LANES cycles on a
  // core. Core indices are built as {lane, core in lane}.
  if (NUM_CORES != 8 * NUM_RAILS || CORES_PER_LANE < 2
      || (1 << LANE_CORE_W) != CORES_PER_LANE
      || NUM_EVENTS < NUM_LANES || NUM_EVENTS > MAX_EVENTS) begin : g_bad_build
    $error("unsupported estimator build");
  end

  // Window and snapshot
  logic window_close;
  count_t [NUM_CORES-1:0][NUM_EVENTS-1:0] count_snap;
  logic [NUM_CORES-1:0][POWERED_W-1:0] powered_snap;
  temp_t [NUM_CORES-1:0] temp_snap;
  level_t [NUM_CORES-1:0] level_snap;

  // Rail terms
  logic vavg_done;
  vrail_t [NUM_RAILS-1:0] vavg;
  scale_t [NUM_RAILS-1:0] scale;
  recip_t [NUM_RAILS-1:0] recip;
  logic [NUM_RAILS-1:0] recip_busy;

  // Core frequency terms
  freq_t [NUM_CORES-1:0] favg;
  freq_t [NUM_CORES-1:0] favg_window;
  logic [NUM_CORES-1:0][UNIT_RECIP_W-1:0] unit_recip;
  logic [NUM_CORES-1:0] unit_recip_busy;

  // Leakage
  logic leak_valid;
  logic [CORE_IDX_W-1:0] leak_core;
  power_t leak;
  power_t [NUM_CORES-1:0] leak_work;

  // Lane schedule
  logic lane_start;
  logic step_active;
  logic [LANE_CORE_W-1:0] step_core;
  logic [EVENT_IDX_W-1:0] step_event;
  logic step_last;
  logic step_final;
  coef_t coef_q;
  logic select_valid;
  logic select_last;
  logic select_final;
  logic [LANE_CORE_W-1:0] select_core;
  logic multiply_valid;
  logic multiply_last;
  logic multiply_final;
  logic [LANE_CORE_W-1:0] multiply_core;
  logic hold_valid;
  logic hold_final;
  logic [LANE_CORE_W-1:0] hold_core;
  activity_t [NUM_LANES-1:0] lane_activity;

  // Hand-over to the core pipeline
  logic serial_busy;
  logic [LANE_IDX_W-1:0] serial_lane;
  logic [LANE_IDX_W-1:0] pipe_lane;
  logic pipe_valid;
  logic pipe_last;
  logic [CORE_IDX_W-1:0] pipe_core;
  activity_t pipe_activity;

  // Per-core results
  logic unit_valid;
  logic [CORE_IDX_W-1:0] unit_core;
  activity_t unit;
  logic power_valid;
  logic [CORE_IDX_W-1:0] power_core;
  power_t power;
  logic current_valid;
  logic current_last;
  logic [CORE_IDX_W-1:0] current_core;
  current_t current;

  // Committed bank
  logic window_done;
  activity_t [NUM_CORES-1:0] bank_activity;
  activity_t [NUM_CORES-1:0] bank_act_unit;
  freq_t [NUM_CORES-1:0] bank_favg;
  power_t [NUM_CORES-1:0] bank_leakage;
  power_t [NUM_CORES-1:0] bank_power;
  current_t [NUM_CORES-1:0] bank_current;
  level_t [NUM_CORES-1:0] bank_level;
  logic [NUM_CORES-1:0] bank_gated;
  rail_power_t [NUM_RAILS-1:0] bank_rail_power;
  rail_current_t [NUM_RAILS-1:0] bank_rail_current;
  vrail_t [NUM_RAILS-1:0] bank_rail_vavg;
  scale_t [NUM_RAILS-1:0] bank_rail_scale;
  recip_t [NUM_RAILS-1:0] bank_rail_recip;
  pkg_power_t bank_pkg_power;

  msk_est_window #(
      .NUM_CORES (NUM_CORES),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .activity(activity),
      .powered(idle.powered),
      .temp(temp.temp),
      .level(opstate.level),
      .window_close(window_close),
      .count_snap(count_snap),
      .powered_snap(powered_snap),
      .temp_snap(temp_snap),
      .level_snap(level_snap)
  );

  msk_est_vsum #(
      .NUM_RAILS(NUM_RAILS)
  ) u_vsum (
      .clk(clk),
      .rst_n(rst_n),
      .window_close(window_close),
      .vforce(opstate.vforce),
      .vavg_done(vavg_done),
      .vavg(vavg),
      .scale(scale)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_recip
    msk_est_recip #(
        .DIVISOR_W  (VRAIL_W),
        .QUOTIENT_W (RECIP_W),
        .DIVISOR_MIN(RECIP_VMIN),
        .DIVIDEND   (RECIP_DIVIDEND)
    ) u_recip (
        .clk(clk),
        .rst_n(rst_n),
        .start(vavg_done),
        .divisor_in(vavg[r]),
        .busy(recip_busy[r]),
        .quotient(recip[r])
    );
  end

  msk_est_fsum #(
      .NUM_CORES(NUM_CORES)
  ) u_fsum (
      .clk(clk),
      .rst_n(rst_n),
      .window_close(window_close),
      .powered(idle.powered),
      .clocked(core_clk_en),
      .level(opstate.level),
      .level_freq(cfg.level_freq),
      .favg_run(favg),
      .favg_window(favg_window)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_unit_recip
    msk_est_recip #(
        .DIVISOR_W  (FREQ_W),
        .QUOTIENT_W (UNIT_RECIP_W),
        .DIVISOR_MIN(UNIT_DIVISOR_MIN),
        .DIVIDEND   (UNIT_DIVIDEND)
    ) u_unit_recip (
        .clk(clk),
        .rst_n(rst_n),
        .start(vavg_done),
        .divisor_in(favg[c]),
        .busy(unit_recip_busy[c]),
        .quotient(unit_recip[c])
    );
  end

  msk_est_leakage #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_leakage (
      .clk(clk),
      .rst_n(rst_n),
      .start(vavg_done),
      .vavg(vavg),
      .temp(temp_snap),
      .powered(powered_snap),
      .grid(cfg.leak_grid),
      .ret_frac(cfg.ret_frac),
      .leak_valid(leak_valid),
      .leak_core(leak_core),
      .leak(leak)
  );

  // Delay the lane start
  if (LANE_DELAY == 0) begin : g_start_now
    assign lane_start = window_close;
  end else begin : g_start_late
    logic [LANE_DELAY-1:0] close_delay;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        close_delay <= '0;
      end else begin
        close_delay <= (close_delay << 1) | LANE_DELAY'(window_close);
      end
    end

    assign lane_start = close_delay[LANE_DELAY-1];
  end

  // Step every lane through its cores, one event per cycle
  assign step_last  = step_event == EVENT_IDX_W'(NUM_EVENTS - 1);
  assign step_final = step_last && step_core == LANE_CORE_W'(CORES_PER_LANE - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_active <= 1'b0;
      step_core   <= '0;
      step_event  <= '0;
    end else if (lane_start) begin
      step_active <= 1'b1;
      step_core   <= '0;
      step_event  <= '0;
    end else if (step_active) begin
      if (step_last) begin
        step_event <= '0;
        step_core  <= step_core + LANE_CORE_W'(1);
      end else begin
        step_event <= step_event + EVENT_IDX_W'(1);
      end
      if (step_final) begin
        step_active <= 1'b0;
      end
    end
  end

  // Read the coefficient once for all lanes
  always_ff @(posedge clk) begin
    if (step_active) begin
      coef_q <= cfg.coef[step_event];
    end
  end

  // Follow each step through select, multiply and accumulate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid   <= 1'b0;
      select_last    <= 1'b0;
      select_final   <= 1'b0;
      select_core    <= '0;
      multiply_valid <= 1'b0;
      multiply_last  <= 1'b0;
      multiply_final <= 1'b0;
      multiply_core  <= '0;
      hold_valid     <= 1'b0;
      hold_final     <= 1'b0;
      hold_core      <= '0;
    end else begin
      select_valid   <= step_active;
      select_last    <= step_last;
      select_final   <= step_final;
      select_core    <= step_core;
      multiply_valid <= select_valid;
      multiply_last  <= select_last;
      multiply_final <= select_final;
      multiply_core  <= select_core;
      hold_valid     <= multiply_valid && multiply_last;
      if (multiply_valid && multiply_last) begin
        hold_final <= multiply_final;
        hold_core  <= multiply_core;
      end
    end
  end

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    msk_est_lane #(
        .CORES_PER_LANE(CORES_PER_LANE),
        .NUM_EVENTS(NUM_EVENTS)
    ) u_lane (
        .clk(clk),
        .counts(count_snap[k*CORES_PER_LANE+:CORES_PER_LANE]),
        .select_en(step_active),
        .select_core(step_core),
        .select_event(step_event),
        .multiply_en(select_valid),
        .coef(coef_q),
        .accumulate_en(multiply_valid),
        .accumulate_last(multiply_last),
        .activity(lane_activity[k])
    );
  end

  // Pass the lanes' results on one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serial_busy <= 1'b0;
      serial_lane <= '0;
    end else if (hold_valid) begin
      serial_busy <= 1'b1;
      serial_lane <= LANE_IDX_W'(1);
    end else if (serial_busy) begin
      serial_busy <= serial_lane != LANE_IDX_W'(NUM_LANES - 1);
      serial_lane <= serial_lane + LANE_IDX_W'(1);
    end
  end

  assign pipe_lane = hold_valid ? '0 : serial_lane;
  assign pipe_valid = hold_valid || serial_busy;
  assign pipe_last = hold_final && pipe_lane == LANE_IDX_W'(NUM_LANES - 1);
  assign pipe_core = {pipe_lane, hold_core};
  assign pipe_activity = lane_activity[pipe_lane];

  msk_est_core_pipe #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .UNIT_RECIP_W(UNIT_RECIP_W)
  ) u_core_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pipe_valid),
      .in_last(pipe_last),
      .in_core(pipe_core),
      .in_activity(pipe_activity),
      .scale(scale),
      .leak(leak_work),
      .recip(recip),
      .unit_recip(unit_recip),
      .unit_valid(unit_valid),
      .unit_core(unit_core),
      .unit(unit),
      .power_valid(power_valid),
      .power_core(power_core),
      .power(power),
      .current_valid(current_valid),
      .current_last(current_last),
      .current_core(current_core),
      .current(current)
  );

  msk_est_bank #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .window_close(window_close),
      .activity_valid(pipe_valid),
      .activity_core(pipe_core),
      .activity_in(pipe_activity),
      .unit_valid(unit_valid),
      .unit_core(unit_core),
      .unit_in(unit),
      .leak_valid(leak_valid),
      .leak_core(leak_core),
      .leak_in(leak),
      .power_valid(power_valid),
      .power_core(power_core),
      .power_in(power),
      .current_valid(current_valid),
      .current_last(current_last),
      .current_core(current_core),
      .current_in(current),
      .level_snap(level_snap),
      .favg_snap(favg_window),
      .powered_snap(powered_snap),
      .vavg(vavg),
      .scale(scale),
      .recip(recip),
      .leak_work(leak_work),
      .window_done(window_done),
      .activity(bank_activity),
      .act_unit(bank_act_unit),
      .favg(bank_favg),
      .leakage(bank_leakage),
      .power(bank_power),
      .current(bank_current),
      .level(bank_level),
      .gated(bank_gated),
      .rail_power(bank_rail_power),
      .rail_current(bank_rail_current),
      .rail_vavg(bank_rail_vavg),
      .rail_scale(bank_rail_scale),
      .rail_recip(bank_rail_recip),
      .pkg_power(bank_pkg_power)
  );

  // Publish
  assign est.window_close = window_close;
  assign est.window_done = window_done;
  assign est.activity = bank_activity;
  assign est.act_unit = bank_act_unit;
  assign est.favg = bank_favg;
  assign est.leakage = bank_leakage;
  assign est.power = bank_power;
  assign est.current = bank_current;
  assign est.level = bank_level;
  assign est.gated = bank_gated;
  assign est.rail_power = bank_rail_power;
  assign est.rail_current = bank_rail_current;
  assign est.rail_vavg = bank_rail_vavg;
  assign est.rail_scale = bank_rail_scale;
  assign est.rail_recip = bank_rail_recip;
  assign est.pkg_power = bank_pkg_power;

endmodule
