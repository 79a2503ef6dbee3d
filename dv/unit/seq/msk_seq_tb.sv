// Sequencer unit testbench

module msk_seq_tb
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16,
    parameter int unsigned NUM_RAILS = 2
);

  localparam int RAIL_CORES = int'(NUM_CORES / NUM_RAILS);
  localparam int MODE_NORMAL = 0;
  localparam int MODE_NEVER = 1;
  localparam int MODE_LATE = 2;
  localparam int MODE_STICKY = 3;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  // Table and timing used by every test
  localparam int SLEW = 'h400;
  localparam int SETTLE = 20;
  localparam int VREG_TIMEOUT = 200;
  localparam int CLK_TIMEOUT = 100;
  localparam int INIT_LEVEL = 6;
  localparam int TOP_VCODE = 255;

  // Target to clock request on a quiet rail: 4 cycles to the effective target, 1 to see the
  // work, then three phase waits of 5 cycles, each entered on the next edge, and the ramp grant.
  // The specification does not fix how soon an idle engine registers its work, so one more
  // phase wait is allowed. A target that waits for a running sequence is later by four waits.
  localparam int PHASE_WAIT = 5;
  localparam int RAISE_LATENCY = 4 + 1 + 3 * (PHASE_WAIT + 1) + 4 + PHASE_WAIT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(8)
  ) cfg ();
  msk_target_if #(.NUM_CORES(NUM_CORES)) target ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) thermal_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) droop_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) idle_cap ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) ramp ();
  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate ();
  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();

  logic [NUM_CORES-1:0] droop_hold;
  vcode_t [NUM_RAILS-1:0] vreg_code;
  logic [NUM_RAILS-1:0] vreg_req;
  logic [NUM_RAILS-1:0] vreg_ack;
  clk_code_t [NUM_CORES-1:0] clkgen_code;
  logic [NUM_CORES-1:0] clkgen_req;
  logic [NUM_CORES-1:0] clkgen_ack;

  // Device controls and state
  int vreg_mode[NUM_RAILS];
  int vreg_latency[NUM_RAILS];
  int vreg_hold[NUM_RAILS];
  logic [NUM_RAILS-1:0] vreg_preset;
  logic [7:0] vreg_preset_code[NUM_RAILS];
  logic [NUM_RAILS-1:0] vreg_stray;
  logic [7:0] vreg_taken[NUM_RAILS];
  int unsigned vreg_voltage[NUM_RAILS];
  int clk_mode[NUM_CORES];
  int clk_latency[NUM_CORES];
  int clk_hold[NUM_CORES];
  logic [NUM_CORES-1:0] clk_preset;
  logic [7:0] clk_preset_code[NUM_CORES];
  logic [NUM_CORES-1:0] clk_stray;
  logic [7:0] clk_taken[NUM_CORES];
  int unsigned clk_unused_voltage[NUM_CORES];

  // Acknowledges held high by a test, over the devices' own
  logic [NUM_RAILS-1:0] vreg_dev_ack;
  logic [NUM_CORES-1:0] clk_dev_ack;
  logic [NUM_RAILS-1:0] vreg_ack_force = '0;
  logic [NUM_CORES-1:0] clk_ack_force = '0;

  // Reference state of the testbench
  int vmin_table[NUM_LEVELS];
  int tgt[NUM_CORES];
  int ramp_delay[NUM_CORES];
  int ramp_count[NUM_CORES];
  longint grant_cycle[NUM_CORES];
  int last_clk_req[NUM_CORES];
  int last_vreg_req[NUM_RAILS];
  longint req_start_v[NUM_RAILS];
  longint req_start_c[NUM_CORES];
  logic [NUM_RAILS-1:0] vreg_ack_seen;
  logic [NUM_CORES-1:0] clk_ack_seen;
  logic enabled = 1'b0;
  logic safety_on = 1'b0;
  int cap_watch_core = -1;
  int cap_watch_level = 15;
  longint cap_watch_from = 0;
  int clk_req_count[NUM_CORES];
  int vreg_req_count[NUM_RAILS];
  longint init_ack_cycle[NUM_RAILS];
  logic [NUM_CORES-1:0] init_seen;
  logic [NUM_CORES-1:0] droop_hold_q;
  logic [NUM_CORES-1:0] grant_by_test;
  logic [NUM_CORES-1:0] grant_force;
  logic reset_applied = 1'b0;

  // Highest clock level and regulator code that a new request may ask for while watched
  logic request_watch = 1'b0;
  int watch_top_level = 15;
  int watch_top_code = 255;
  int watch_clk_count = 0;
  int watch_vreg_count = 0;
  logic [NUM_CORES-1:0] clkgen_req_q;
  logic [NUM_RAILS-1:0] vreg_req_q;

  // Caps as driven, for the initial level of each core
  int slow_cap_d1[NUM_CORES];
  int slow_cap_d2[NUM_CORES];
  int slow_cap_d3[NUM_CORES];
  int init_rule_q[NUM_CORES];
  int zero_rule_q[NUM_CORES];
  int init_req_count[NUM_CORES];
  int init_mismatch_count = 0;
  logic [NUM_CORES-1:0] zeroed;
  logic [NUM_RAILS-1:0] rail_running;
  logic [NUM_RAILS-1:0] rail_running_q;
  logic start_check = 1'b0;
  int start_checked = 0;

  // Device models
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_vreg
    msk_seq_tb_device #(
        .REGULATOR(1'b1)
    ) u_vreg (
        .clk(clk),
        .req(vreg_req[rail]),
        .code(vreg_code[rail]),
        .ack(vreg_dev_ack[rail]),
        .mode(vreg_mode[rail]),
        .latency(vreg_latency[rail]),
        .hold(vreg_hold[rail]),
        .slew_step(cfg.slew_step),
        .preset(vreg_preset[rail]),
        .preset_code(vreg_preset_code[rail]),
        .stray(vreg_stray[rail]),
        .taken(vreg_taken[rail]),
        .voltage(vreg_voltage[rail])
    );
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_clkgen
    msk_seq_tb_device #(
        .REGULATOR(1'b0)
    ) u_clkgen (
        .clk(clk),
        .req(clkgen_req[core]),
        .code(clkgen_code[core]),
        .ack(clk_dev_ack[core]),
        .mode(clk_mode[core]),
        .latency(clk_latency[core]),
        .hold(clk_hold[core]),
        .slew_step(cfg.slew_step),
        .preset(clk_preset[core]),
        .preset_code(clk_preset_code[core]),
        .stray(clk_stray[core]),
        .taken(clk_taken[core]),
        .voltage(clk_unused_voltage[core])
    );
  end

  msk_opp_sequencer #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .target(target),
      .thermal_cap(thermal_cap),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .droop_hold(droop_hold),
      .ramp(ramp),
      .opstate(opstate),
      .status(status),
      .vreg_code(vreg_code),
      .vreg_req(vreg_req),
      .vreg_ack(vreg_ack),
      .clkgen_code(clkgen_code),
      .clkgen_req(clkgen_req),
      .clkgen_ack(clkgen_ack)
  );

  assign vreg_ack = vreg_dev_ack | vreg_ack_force;
  assign clkgen_ack = clk_dev_ack | clk_ack_force;

  always #5 clk = ~clk;

  // Clock codes are 0x20 + 4 x level
  function automatic int code_level(logic [7:0] code);
    if (code < 8'h20) return 0;
    return (int'(code) - 'h20) / 4;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int expected_level(int core);
    int level;
    level = max2(tgt[core], int'(cfg.sw_floor[core]));
    level = min2(level, int'(cfg.sw_ceiling[core]));
    level = min2(level, int'(thermal_cap.cap[core]));
    level = min2(level, int'(droop_cap.cap[core]));
    level = min2(level, int'(idle_cap.cap[core]));
    return level;
  endfunction

  function automatic int expected_vcode(int rail);
    int code = 0;
    for (int core = rail * RAIL_CORES; core < (rail + 1) * RAIL_CORES; core++) begin
      code = max2(code, vmin_table[expected_level(core)]);
    end
    return code;
  endfunction

  function automatic int wait_cycles(int distance);
    return (distance * 51200 + SLEW - 1) / SLEW + SETTLE;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
  endtask

  // Count cycles and run the watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[%0d] ERROR watchdog expired in %s", cycle, test_name);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Check rail voltage against every core's real clock
  always @(posedge clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      int rail;
      int level;
      rail  = core / RAIL_CORES;
      level = code_level(clk_taken[core]);
      if (safety_on && vreg_voltage[rail] < 32'(vmin_table[level] * 51200)) begin
        fail($sformatf(
             "rail %0d at %0d/256 rail codes under core %0d level %0d (needs code %0d)",
             rail,
             vreg_voltage[rail],
             core,
             level,
             vmin_table[level]
             ));
      end
    end
  end

  // Grant ramp requests after a short delay, or when a test says so
  always @(posedge clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      ramp.grant[core] <= grant_by_test[core] & grant_force[core] & ramp.req[core];
      if (grant_by_test[core] && grant_force[core] && ramp.req[core]) grant_cycle[core] <= cycle;
      if (rst_n && ramp.req[core] && !ramp.grant[core] && !grant_by_test[core]) begin
        if (ramp_count[core] >= ramp_delay[core]) begin
          ramp.grant[core]  <= 1'b1;
          grant_cycle[core] <= cycle;
          ramp_count[core]  <= 0;
        end else begin
          ramp_count[core] <= ramp_count[core] + 1;
        end
        if (int'(ramp.to_level[core]) <= int'(ramp.from_level[core])) begin
          fail($sformatf(
               "core %0d ramp request from %0d to %0d is no increase",
               core,
               ramp.from_level[core],
               ramp.to_level[core]
               ));
        end
      end
    end
  end

  // Compute the initial level of the cycle that just ended from the caps driven in it. The
  // software ceiling and the four caps count as they stood three cycles earlier, the droop and
  // thermal caps also as they stand in that cycle.
  always @(posedge clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      int slow_cap;
      int fast_cap;
      fast_cap = min2(int'(thermal_cap.cap[core]), int'(droop_cap.cap[core]));
      slow_cap = min2(min2(fast_cap, int'(idle_cap.cap[core])), int'(cfg.sw_ceiling[core]));
      slow_cap_d1[core] <= slow_cap;
      slow_cap_d2[core] <= slow_cap_d1[core];
      slow_cap_d3[core] <= slow_cap_d2[core];
      init_rule_q[core] <= min2(min2(INIT_LEVEL, slow_cap_d3[core]), fast_cap);
      zero_rule_q[core] <= min2(slow_cap_d3[core], fast_cap);
    end
  end

  // Rails in normal sequencing, to check each rail's cores in the cycle it starts
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_running
    assign rail_running[rail] = u_dut.g_rail[rail].u_rail.running;
  end

  // A core lowered to 0 in the voltage step stays there for the first sequence, every other
  // core is at its initial level under the caps of the present cycle
  always @(posedge clk) begin
    rail_running_q <= rail_running;
    if (rst_n && start_check) begin
      int checked;
      int expected;
      checked = 0;
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (rail_running[rail] && !rail_running_q[rail]) begin
          for (int core = rail * RAIL_CORES; core < (rail + 1) * RAIL_CORES; core++) begin
            expected = zeroed[core] ? 0 : init_rule_q[core];
            checked++;
            if ((code_level(clk_taken[core]) != expected)
                || (int'(opstate.level[core]) != expected)) begin
              fail($sformatf(
                   "core %0d when rail %0d starts sequencing: device level %0d, published %0d, expected %0d",
                   core,
                   rail,
                   code_level(
                       clk_taken[core]
                   ),
                   opstate.level[core],
                   expected
                   ));
            end
          end
        end
      end
      start_checked <= start_checked + checked;
    end
  end

  // Check that no rail leaves FREQ_DOWN while one of its clock requests is high
  localparam logic [2:0] PH_FREQ_DOWN = 3'd1;

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_phase
    logic [2:0] phase;
    logic [2:0] phase_q = '0;
    logic [RAIL_CORES-1:0] req_q = '0;

    assign phase = u_dut.g_rail[rail].u_rail.phase;

    always @(posedge clk) begin
      phase_q <= phase;
      req_q <= clkgen_req[rail*RAIL_CORES+:RAIL_CORES];
      if (rst_n && (phase_q == PH_FREQ_DOWN) && (phase != PH_FREQ_DOWN) && (req_q != '0)) begin
        fail($sformatf("rail %0d left FREQ_DOWN with clock requests %b high", rail, req_q));
      end
    end
  end

  // Track the edges that applied the reset
  // The sequencer resets synchronously, so its requests are checked only from the second edge
  // of a reset. At the first edge they still hold the state from before the reset, which is
  // random at time 0.
  always @(posedge clk) begin
    reset_applied <= !rst_n;
  end

  // Clock requests: ramp grant for increases, cap watch, init order, timeouts
  always @(posedge clk) begin
    if (!rst_n) begin
      // A reset cuts a request short, which is no timeout
      for (int core = 0; core < NUM_CORES; core++) begin
        last_clk_req[core] <= -1;
        req_start_c[core]  <= -1;
      end
      if (reset_applied && (clkgen_req != '0)) fail("clock request during reset");
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        int rail;
        int level;
        rail  = core / RAIL_CORES;
        level = code_level(clkgen_code[core]);
        if (clkgen_req[core] && (req_start_c[core] < 0)) begin
          req_start_c[core]   <= cycle;
          clk_ack_seen[core]  <= clkgen_ack[core];
          clk_req_count[core] <= clk_req_count[core] + 1;
          last_clk_req[core]  <= level;
          if (!enabled) fail($sformatf("core %0d clock request before enable", core));
          if (init_seen[core] && (last_clk_req[core] >= 0) && (level > last_clk_req[core])
              && (cycle - grant_cycle[core] > 2)) begin
            fail($sformatf("core %0d raised to %0d without a ramp grant", core, level));
          end
          if ((core / RAIL_CORES == cap_watch_core / RAIL_CORES) && (cap_watch_core >= 0)
              && (cycle > cap_watch_from) && (level > cap_watch_level)) begin
            fail($sformatf(
                 "core %0d sent level %0d above the lowered cap %0d", core, level, cap_watch_level
                 ));
          end
          if (!init_seen[core] && (level == 0) && (zero_rule_q[core] < 15)
              && ((init_ack_cycle[rail] < 0) || (cycle < init_ack_cycle[rail]
              + longint'(wait_cycles(vmin_table[15]) + PHASE_WAIT + 2)))) begin
            init_seen[core] <= 1'b1;
            zeroed[core] <= 1'b1;
            init_req_count[core] <= init_req_count[core] + 1;
            $display("[%0d] core %0d lowered to 0 in the voltage step", cycle, core);
          end else if (!init_seen[core]) begin
            init_seen[core] <= 1'b1;
            init_req_count[core] <= init_req_count[core] + 1;
            if (level != init_rule_q[core]) begin
              init_mismatch_count <= init_mismatch_count + 1;
              fail($sformatf(
                   "core %0d first request %0d, initial level under its caps %0d",
                   core,
                   level,
                   init_rule_q[core]
                   ));
            end
            if ((init_ack_cycle[rail] < 0) || (cycle < init_ack_cycle[rail] + longint'(wait_cycles(
                    vmin_table[15]
                )))) begin
              fail($sformatf("core %0d clock set before the full-range slew wait", core));
            end
          end
        end else if (clkgen_req[core]) begin
          if (clkgen_ack[core]) clk_ack_seen[core] <= 1'b1;
        end else if (req_start_c[core] >= 0) begin
          if (!clk_ack_seen[core] && (cycle - req_start_c[core] != longint'(CLK_TIMEOUT))) begin
            fail($sformatf(
                 "core %0d request dropped after %0d cycles without ack",
                 core,
                 cycle - req_start_c[core]
                 ));
          end
          req_start_c[core] <= -1;
        end
      end
    end
  end

  // Regulator requests: init code, droop hold, timeouts
  always @(posedge clk) begin
    droop_hold_q <= droop_hold;
    if (!rst_n) begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        last_vreg_req[rail] <= -1;
        req_start_v[rail]   <= -1;
      end
      if (reset_applied && (vreg_req != '0)) fail("regulator request during reset");
    end else begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (vreg_req[rail] && (req_start_v[rail] < 0)) begin
          req_start_v[rail] <= cycle;
          vreg_ack_seen[rail] <= vreg_ack[rail];
          vreg_req_count[rail] <= vreg_req_count[rail] + 1;
          last_vreg_req[rail] <= int'(vreg_code[rail]);
          if (!enabled) fail($sformatf("rail %0d request before enable", rail));
          if ((last_vreg_req[rail] < 0) && (int'(vreg_code[rail]) != vmin_table[15])) begin
            fail($sformatf("rail %0d first request code %0d", rail, vreg_code[rail]));
          end
          if ((last_vreg_req[rail] >= 0) && (int'(vreg_code[rail]) < last_vreg_req[rail])
              && (droop_hold_q[rail*RAIL_CORES+:RAIL_CORES] != '0)) begin
            fail($sformatf("rail %0d lowered during droop hold", rail));
          end
        end else if (vreg_req[rail]) begin
          if (vreg_ack[rail] && !vreg_ack_seen[rail]) begin
            vreg_ack_seen[rail] <= 1'b1;
            if (init_ack_cycle[rail] < 0) init_ack_cycle[rail] <= cycle;
          end
        end else if (req_start_v[rail] >= 0) begin
          if (!vreg_ack_seen[rail] && (cycle - req_start_v[rail] != longint'(VREG_TIMEOUT))) begin
            fail($sformatf(
                 "rail %0d request dropped after %0d cycles without ack",
                 rail,
                 cycle - req_start_v[rail]
                 ));
          end
          req_start_v[rail] <= -1;
        end
      end
    end
  end

  // Check every new request against the watched limits
  always @(posedge clk) begin
    clkgen_req_q <= clkgen_req;
    vreg_req_q   <= vreg_req;
    if (rst_n && request_watch) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (clkgen_req[core] && !clkgen_req_q[core]) begin
          watch_clk_count++;
          if (code_level(clkgen_code[core]) > watch_top_level) begin
            fail($sformatf(
                 "core %0d asked for level %0d, above the latest target %0d",
                 core,
                 code_level(
                     clkgen_code[core]
                 ),
                 watch_top_level
                 ));
          end
        end
      end
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (vreg_req[rail] && !vreg_req_q[rail]) begin
          watch_vreg_count++;
          if (int'(vreg_code[rail]) > watch_top_code) begin
            fail($sformatf(
                 "rail %0d asked for code %0d, above %0d", rail, vreg_code[rail], watch_top_code
                 ));
          end
        end
      end
    end
  end

  // Test steps
  task automatic step(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic dut_reset();
    rst_n <= 1'b0;
    enabled = 1'b0;
    cfg.loop_en <= 1'b0;
    for (int rail = 0; rail < NUM_RAILS; rail++) init_ack_cycle[rail] = -1;
    init_seen = '0;
    zeroed = '0;
    step(4);
    rst_n <= 1'b1;
    step(1);
  endtask

  task automatic enable();
    enabled = 1'b1;
    cfg.loop_en <= 1'b1;
  endtask

  task automatic wait_init();
    longint start = cycle;
    while (!opstate.init_done) begin
      step(1);
      if (cycle - start > 200_000) begin
        fail("initialization did not finish");
        return;
      end
    end
    $display("[%0d] initialization done", cycle);
  endtask

  // Wait until no request, no ramp request and no slew for a while
  task automatic wait_quiet();
    int calm = 0;
    longint start = cycle;
    while (calm < 300) begin
      logic busy = (vreg_req != '0) || (clkgen_req != '0) || (ramp.req != '0);
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (vreg_voltage[rail] != int'(vreg_taken[rail]) * 51200) busy = 1'b1;
      end
      calm = busy ? 0 : calm + 1;
      step(1);
      if (cycle - start > 500_000) begin
        fail("sequencer did not settle");
        return;
      end
    end
  endtask

  // Assign whole vectors. Verilator keeps only the last nonblocking write to an element of a
  // packed array made in a loop that it does not unroll, in an initial block or its tasks.
  task automatic set_targets(int level_of[NUM_CORES]);
    level_t [NUM_CORES-1:0] levels;
    @(posedge clk);
    for (int core = 0; core < NUM_CORES; core++) begin
      tgt[core] = level_of[core];
      levels[core] = level_t'(level_of[core]);
    end
    target.level <= levels;
    target.valid <= 1'b1;
    @(posedge clk);
    target.valid <= 1'b0;
  endtask

  task automatic set_all_targets(int level);
    int level_of[NUM_CORES];
    foreach (level_of[core]) level_of[core] = level;
    set_targets(level_of);
  endtask

  // Compare the devices and published state with the reference
  task automatic check_settled(string what);
    int mismatches = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      int level = expected_level(core);
      if ((code_level(
              clk_taken[core]
          ) != level) || (int'(opstate.level[core]) != level) ||
              (int'(opstate.committed[core]) != level)) begin
        mismatches++;
        fail($sformatf(
             "%s: core %0d device level %0d published %0d expected %0d",
             what,
             core,
             code_level(
                 clk_taken[core]
             ),
             opstate.level[core],
             level
             ));
      end
    end
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      int code = expected_vcode(rail);
      if ((int'(vreg_taken[rail]) != code) || (int'(opstate.setpoint[rail]) != code)
          || (int'(opstate.vfloor[rail]) != code) || (int'(opstate.vforce[rail]) != code * 200)) begin
        mismatches++;
        fail($sformatf(
             "%s: rail %0d device code %0d setpoint %0d floor %0d expected %0d",
             what,
             rail,
             vreg_taken[rail],
             opstate.setpoint[rail],
             opstate.vfloor[rail],
             code
             ));
      end
    end
    if ((status.vreg_timeout | status.vreg_stray) != '0) fail($sformatf("%s: rail fault", what));
    if ((status.clk_timeout | status.clk_stray) != '0) fail($sformatf("%s: core fault", what));
    $display("[%0d] %s: settled state %s", cycle, what, (mismatches == 0) ? "matches" : "differs");
  endtask

  task automatic clear_faults();
    @(posedge clk);
    cfg.vreg_fault_clr <= '1;
    cfg.clk_fault_clr  <= '1;
    @(posedge clk);
    cfg.vreg_fault_clr <= '0;
    cfg.clk_fault_clr  <= '0;
  endtask

  // Put devices in a safe state that the sequencer does not know
  task automatic preset_devices();
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      int code = vmin_table[$urandom_range(15, 4)];
      vreg_preset_code[rail] = 8'(code);
      for (int core = rail * RAIL_CORES; core < (rail + 1) * RAIL_CORES; core++) begin
        int level = $urandom_range(15, 0);
        while (vmin_table[level] > code) level--;
        clk_preset_code[core] = 8'('h20 + 4 * level);
      end
    end
    vreg_preset = '1;
    clk_preset  = '1;
    @(posedge clk);
    vreg_preset = '0;
    clk_preset  = '0;
    safety_on   = 1'b1;
  endtask

  task automatic start_up();
    preset_devices();
    dut_reset();
    step(50);
    enable();
    wait_init();
    wait_quiet();
    check_settled("after init");
  endtask

  // Tests
  task automatic test_init();
    preset_devices();
    dut_reset();
    $display("[%0d] idle for 500 cycles with the loop disabled", cycle);
    step(500);
    if ((vreg_req_count.sum() != 0) || (clk_req_count.sum() != 0)) fail("request before enable");
    if (opstate.ceiling[0] != 4'hF || opstate.vfloor[0] != '0) fail("reset bounds wrong");
    enable();
    wait_init();
    wait_quiet();
    check_settled("init");
  endtask

  task automatic test_raise_lower();
    start_up();
    for (int round = 0; round < 4; round++) begin
      int level_of[NUM_CORES];
      foreach (level_of[core]) level_of[core] = $urandom_range(15, 0);
      $display("[%0d] round %0d: new targets", cycle, round);
      set_targets(level_of);
      wait_quiet();
      check_settled($sformatf("round %0d", round));
    end
    $display("[%0d] all cores to the top level and back to 0", cycle);
    set_all_targets(15);
    wait_quiet();
    check_settled("all up");
    set_all_targets(0);
    wait_quiet();
    check_settled("all down");
  endtask

  task automatic test_cap_in_slew();
    level_t [NUM_CORES-1:0] caps;
    start_up();
    set_all_targets(2);
    wait_quiet();
    check_settled("low start");
    $display("[%0d] raise rail 0 to 14 and cap it at 5 during the slew wait", cycle);
    for (int core = 0; core < RAIL_CORES; core++) tgt[core] = 14;
    set_targets(tgt);
    while (!(vreg_req[0] && vreg_ack[0])) step(1);
    step(30);
    cap_watch_core = 0;
    cap_watch_level = 5;
    cap_watch_from = cycle + 4;
    caps = thermal_cap.cap;
    for (int core = 0; core < RAIL_CORES; core++) caps[core] = 4'd5;
    thermal_cap.cap <= caps;
    step(1);
    wait_quiet();
    check_settled("capped in slew");
    cap_watch_core = -1;
  endtask

  task automatic test_vreg_no_ack();
    int count_before;
    start_up();
    set_all_targets(3);
    wait_quiet();
    check_settled("low start");
    $display("[%0d] rail 0 regulator stops acknowledging, rail 0 raised", cycle);
    vreg_mode[0] = MODE_NEVER;
    for (int core = 0; core < RAIL_CORES; core++) tgt[core] = 12;
    set_targets(tgt);
    while (!status.vreg_timeout[0]) step(1);
    $display("[%0d] timeout reported", cycle);
    count_before = clk_req_count.sum();
    step(1000);
    if (clk_req_count.sum() != count_before) fail("clock request on a timed-out rail");
    if (opstate.rail_fault[0] !== 1'b1) fail("rail fault not published");
    $display("[%0d] cap core 1 to level 1 while the rail is faulted", cycle);
    thermal_cap.cap[1] <= 4'd1;
    step(400);
    if (code_level(clk_taken[1]) != 1) fail("decrease not issued on a faulted rail");
    $display("[%0d] regulator repaired, fault cleared", cycle);
    vreg_mode[0] = MODE_NORMAL;
    count_before = vreg_req_count[0];
    clear_faults();
    step(3);
    if ((vreg_req_count[0] != count_before + 1) || (int'(vreg_code[0]) != vmin_table[12])) begin
      fail("timed-out request not re-issued");
    end
    wait_quiet();
    check_settled("after clear");
  endtask

  task automatic test_clk_late_ack();
    start_up();
    set_all_targets(4);
    wait_quiet();
    check_settled("low start");
    $display("[%0d] core 0 clock generator turns slow, core 0 raised to 12", cycle);
    clk_mode[0] = MODE_LATE;
    clk_latency[0] = CLK_TIMEOUT + 60;
    tgt[0] = 12;
    set_targets(tgt);
    while (!(clkgen_req[0] && code_level(clkgen_code[0]) == 12)) step(1);
    step(40);
    $display("[%0d] cap core 0 to 2 while its request is pending", cycle);
    thermal_cap.cap[0] <= 4'd2;
    while (!status.clk_timeout[0]) step(1);
    $display("[%0d] timeout reported", cycle);
    step(600);
    if (code_level(clk_taken[0]) != 12) fail("late acknowledge did not land as modelled");
    if (int'(opstate.ceiling[0]) != 12) fail($sformatf("ceiling %0d, not 12", opstate.ceiling[0]));
    if (int'(vreg_taken[0]) < vmin_table[12]) fail("rail lowered below the ceiling");
    step(2000);
    if (int'(vreg_taken[0]) < vmin_table[12]) fail("rail lowered below the ceiling");
    $display("[%0d] clock generator repaired, fault cleared", cycle);
    clk_mode[0] = MODE_NORMAL;
    clk_latency[0] = 20;
    clear_faults();
    wait_quiet();
    check_settled("after clear");
  endtask

  task automatic test_reset_mid();
    start_up();
    set_all_targets(1);
    wait_quiet();
    $display("[%0d] raise all cores and reset during the slew wait", cycle);
    set_all_targets(13);
    while (!(vreg_req[NUM_RAILS-1] && vreg_ack[NUM_RAILS-1])) step(1);
    step(100);
    dut_reset();
    step(20);
    $display("[%0d] enable after reset", cycle);
    for (int core = 0; core < NUM_CORES; core++) tgt[core] = INIT_LEVEL;
    enable();
    wait_init();
    wait_quiet();
    check_settled("after reset");
    set_all_targets(9);
    wait_quiet();
    check_settled("after raise");
  endtask

  task automatic test_stray_ack();
    int count_before;
    start_up();
    $display("[%0d] unprompted acknowledges on rail %0d and core 3", cycle, NUM_RAILS - 1);
    vreg_stray[NUM_RAILS-1] <= 1'b1;
    clk_stray[3] <= 1'b1;
    step(1);
    vreg_stray[NUM_RAILS-1] <= 1'b0;
    clk_stray[3] <= 1'b0;
    step(5);
    if (!status.vreg_stray[NUM_RAILS-1] || !status.clk_stray[3]) fail("stray not reported");
    count_before = vreg_req_count[NUM_RAILS-1];
    set_all_targets(14);
    step(3000);
    if (vreg_req_count[NUM_RAILS-1] != count_before) fail("faulted rail started a sequence");
    if (code_level(clk_taken[3]) != INIT_LEVEL) fail("faulted core raised");
    $display("[%0d] clear and expect re-issue", cycle);
    count_before = vreg_req_count[NUM_RAILS-1];
    clear_faults();
    step(3);
    if (vreg_req_count[NUM_RAILS-1] != count_before + 1) fail("rail request not re-issued");
    wait_quiet();
    check_settled("after clear");
  endtask

  task automatic test_random();
    start_up();
    for (int round = 0; round < 12; round++) begin
      int level_of[NUM_CORES];
      foreach (level_of[core]) level_of[core] = $urandom_range(15, 0);
      for (int core = 0; core < NUM_CORES; core++) begin
        clk_latency[core] = $urandom_range(60, 2);
        ramp_delay[core]  = $urandom_range(6, 0);
      end
      for (int rail = 0; rail < NUM_RAILS; rail++) vreg_latency[rail] = $urandom_range(40, 1);
      $display("[%0d] round %0d", cycle, round);
      set_targets(level_of);
      for (int burst = 0; burst < 20; burst++) begin
        int core = $urandom_range(NUM_CORES - 1, 0);
        step($urandom_range(400, 1));
        case ($urandom_range(
            3, 0
        ))
          0: thermal_cap.cap[core] <= level_t'($urandom_range(15, 0));
          1: droop_cap.cap[core] <= level_t'($urandom_range(15, 0));
          2: cfg.sw_floor[core] <= level_t'($urandom_range(8, 0));
          default: droop_hold[core] <= ~droop_hold[core];
        endcase
      end
      droop_hold <= '0;
      wait_quiet();
      check_settled($sformatf("round %0d", round));
    end
  endtask

  // Two targets sent while a raise runs: the second replaces the first, which is never asked for
  task automatic queued_round(int running, int latest, string what);
    set_all_targets(2);
    wait_quiet();
    check_settled($sformatf("%s, low start", what));
    $display("[%0d] %s: every core raised to %0d", cycle, what, running);
    set_all_targets(running);
    while (!(vreg_req[0] && vreg_ack[0])) step(1);
    step(30);
    $display("[%0d] %s: targets 15 and then %0d sent in the slew wait", cycle, what, latest);
    watch_top_level = max2(latest, 2);
    watch_top_code = vmin_table[max2(running, latest)];
    watch_clk_count = 0;
    watch_vreg_count = 0;
    request_watch = 1'b1;
    set_all_targets(15);
    step(8);
    set_all_targets(latest);
    if ((int'(vreg_taken[0]) != vmin_table[running])
        || (vreg_voltage[0] == int'(vreg_taken[0]) * 51200)) begin
      fail($sformatf("%s: rail 0 left its slew wait before the latest target was sent", what));
    end
    wait_quiet();
    request_watch = 1'b0;
    $display("[%0d] %s: %0d clock and %0d regulator requests watched", cycle, what,
             watch_clk_count, watch_vreg_count);
    if (watch_clk_count < NUM_CORES) begin
      fail($sformatf("%s: %0d clock requests after the targets, fewer than the cores", what,
                     watch_clk_count));
    end
    check_settled(what);
  endtask

  task automatic test_replace_queued();
    start_up();
    queued_round(6, 9, "latest above the running plan");
    queued_round(12, 4, "latest below the running plan");
  endtask

  task automatic test_init_wait();
    int late = 0;
    for (int core = 0; core < NUM_CORES; core++)
      clk_latency[core] = $urandom_range(CLK_TIMEOUT - 10, 5);
    preset_devices();
    dut_reset();
    step(50);
    enable();
    wait_init();
    #1;

    // Check every init handshake is complete when init_done rises
    for (int core = 0; core < NUM_CORES; core++) begin
      if (clkgen_req[core] || (int'(opstate.level[core]) != INIT_LEVEL) || (code_level(
              clk_taken[core]
          ) != INIT_LEVEL)) begin
        late++;
        fail($sformatf(
             "core %0d at init_done: request %0b, published level %0d, device level %0d",
             core,
             clkgen_req[core],
             opstate.level[core],
             code_level(
                 clk_taken[core]
             )
             ));
      end
    end
    $display("[%0d] %0d cores not yet at level %0d when init_done rose", cycle, late, INIT_LEVEL);
    wait_quiet();
    check_settled("init");
  endtask

  task automatic test_vforce_down();
    int high_code;
    int low_code;
    int span;
    int under = 0;
    int outside = 0;
    longint start;
    start_up();
    set_all_targets(12);
    wait_quiet();
    check_settled("high start");
    high_code = expected_vcode(0);

    $display("[%0d] lower every core to 2 and follow rail 0 through its slew", cycle);
    set_all_targets(2);
    low_code = expected_vcode(0);
    start = cycle;
    while (!(vreg_req[0] && vreg_ack[0])) begin
      step(1);
      if (cycle - start > 5000) begin
        fail("rail 0 decrease not acknowledged");
        return;
      end
    end
    if (int'(vreg_code[0]) != low_code)
      fail($sformatf("rail 0 sent code %0d, not %0d", vreg_code[0], low_code));

    // Compare the modelled output with the device, which slews at the slowest allowed rate
    span = wait_cycles(high_code - low_code) + 10;
    for (int i = 0; i < span; i++) begin
      step(1);
      #1;
      if (longint'(opstate.vforce[0]) * 256 < longint'(vreg_voltage[0])) under++;
      if ((int'(opstate.vforce[0]) > high_code * 200) || (int'(opstate.vforce[0]) < low_code * 200))
        outside++;
    end
    if (under != 0) fail($sformatf("vforce under the falling rail voltage in %0d cycles", under));
    if (outside != 0)
      fail($sformatf("vforce outside codes %0d..%0d in %0d cycles", low_code, high_code, outside));
    $display("[%0d] %0d cycles of slew checked", cycle, span);
    wait_quiet();
    check_settled("low end");
  endtask

  task automatic test_clk_ack_hold();
    longint start;
    start_up();
    $display("[%0d] core 0 clock generator holds its acknowledge %0d cycles", cycle,
             CLK_TIMEOUT + 40);
    clk_mode[0] = MODE_STICKY;
    clk_hold[0] = CLK_TIMEOUT + 40;
    tgt[0] = 9;
    set_targets(tgt);
    start = cycle;
    while (!(clkgen_req[0] && (code_level(
        clkgen_code[0]
    ) == 9))) begin
      step(1);
      if (cycle - start > 5000) begin
        fail("core 0 not raised");
        return;
      end
    end
    while (clkgen_req[0]) step(1);
    $display("[%0d] request dropped, acknowledge still %0b", cycle, clkgen_ack[0]);

    // Wait out the held acknowledge
    start = cycle;
    while (clkgen_ack[0] && (cycle - start < CLK_TIMEOUT + 100)) step(1);
    step(2);
    if (!status.clk_timeout[0]) fail("acknowledge held past the timeout set no timeout fault");
    if (status.clk_stray[0]) fail("held acknowledge reported as stray");
    if (int'(opstate.level[0]) != 9)
      fail($sformatf("core 0 published level %0d, not 9", opstate.level[0]));

    $display("[%0d] clock generator repaired, fault cleared", cycle);
    clk_mode[0] = MODE_NORMAL;
    clear_faults();
    wait_quiet();
    check_settled("after clear");
  endtask

  task automatic test_idle_latency();
    int level_of[NUM_CORES];
    int worst = 0;
    int first = -1;
    start_up();
    foreach (level_of[core]) level_of[core] = 4;
    level_of[0] = 10;
    set_targets(level_of);
    wait_quiet();
    check_settled("base");

    // Raise core 1 one level under the rail voltage, at every offset against a quiet rail
    for (int offset = 0; offset < 40; offset++) begin
      longint start;
      int latency;
      step(offset);
      level_of[1] = 5;
      start = cycle;
      set_targets(level_of);
      while (!(clkgen_req[1] && (code_level(
          clkgen_code[1]
      ) == 5))) begin
        step(1);
        if (cycle - start > 2000) break;
      end
      latency = int'(cycle - start);
      if (latency > worst) worst = latency;

      // Expect the same latency at every offset, since a quiet rail has no phase to finish
      if (first < 0) first = latency;
      else if (latency != first)
        fail($sformatf(
             "offset %0d: core 1 raised %0d cycles after its target, %0d at offset 0",
             offset,
             latency,
             first
             ));
      if (latency > RAISE_LATENCY) begin
        fail($sformatf(
             "offset %0d: core 1 raised %0d cycles after its target, limit %0d",
             offset,
             latency,
             RAISE_LATENCY
             ));
      end
      wait_quiet();
      level_of[1] = 4;
      set_targets(level_of);
      wait_quiet();
    end
    $display("[%0d] longest raise latency %0d cycles, limit %0d", cycle, worst, RAISE_LATENCY);
    check_settled("after raises");
  endtask

  // Wait for a clock request of one core and return its level
  task automatic wait_clock_request(int core, int limit, output int level, output int waited);
    longint start = cycle;
    logic   was_high = clkgen_req[core];
    level = -1;
    while (!clkgen_req[core] || was_high) begin
      was_high = clkgen_req[core];
      step(1);
      if (cycle - start > limit) begin
        waited = int'(cycle - start);
        return;
      end
    end
    waited = int'(cycle - start);
    level  = code_level(clkgen_code[core]);
  endtask

  // Lower one cap of one core at the edge that starts the present cycle
  task automatic lower_cap(bit droop, int core, int level);
    level_t [NUM_CORES-1:0] caps;
    if (droop) begin
      caps = droop_cap.cap;
      caps[core] = level_t'(level);
      droop_cap.cap <= caps;
    end else begin
      caps = thermal_cap.cap;
      caps[core] = level_t'(level);
      thermal_cap.cap <= caps;
    end
  endtask

  task automatic test_cap_at_grant();
    localparam int CORE = 1;
    localparam int LOW = 5;
    start_up();
    set_all_targets(4);
    wait_quiet();
    check_settled("low start");
    grant_by_test[CORE] = 1'b1;
    for (int source = 0; source < 2; source++) begin
      for (int lead = 2; lead >= 0; lead--) begin
        int level;
        int waited;
        string what;
        what = $sformatf("%s cap lowered %0d cycles before the grant",
                         (source == 0) ? "droop" : "thermal", lead);
        $display("[%0d] %s", cycle, what);

        // Raise core 1 and hold its ramp request
        tgt[CORE] = 12;
        set_targets(tgt);
        while (!ramp.req[CORE]) step(1);
        step(20);

        // Grant in cycle g with the cap lowered in cycle g - lead
        @(posedge clk);
        if (lead == 2) lower_cap(source == 0, CORE, LOW);
        @(posedge clk);
        if (lead == 1) lower_cap(source == 0, CORE, LOW);
        grant_force[CORE] <= 1'b1;
        @(posedge clk);
        if (lead == 0) lower_cap(source == 0, CORE, LOW);
        grant_force[CORE] <= 1'b0;
        #1;
        if (!ramp.grant[CORE]) fail($sformatf("%s: no grant in the intended cycle", what));

        // The increase goes no higher than the new cap
        wait_clock_request(CORE, 200, level, waited);
        if (level != expected_level(CORE)) begin
          fail($sformatf(
               "%s: clock request to level %0d, expected %0d", what, level, expected_level(CORE)));
        end else begin
          $display("[%0d] %s: clock request to level %0d", cycle, what, level);
        end
        wait_quiet();
        check_settled(what);

        // Lift the cap and lower the core again
        tgt[CORE] = 4;
        set_targets(tgt);
        @(posedge clk);
        lower_cap(source == 0, CORE, 15);
        wait_quiet();
        check_settled($sformatf("%s, back to the start", what));
      end
    end
    grant_by_test[CORE] = 1'b0;
  endtask

  task automatic test_hold_raise();
    localparam int HELD = 2;
    localparam int RAISED = 1;
    int level_of[NUM_CORES];
    int level;
    int waited;
    int count_before;
    start_up();
    set_all_targets(12);
    wait_quiet();
    check_settled("high start");

    $display("[%0d] droop hold on core %0d, rail 0 lowered to level 4", cycle, HELD);
    droop_hold[HELD] <= 1'b1;
    foreach (level_of[core]) level_of[core] = (core < RAIL_CORES) ? 4 : 12;
    set_targets(level_of);
    step(600);
    for (int core = 0; core < RAIL_CORES; core++) begin
      if (code_level(clk_taken[core]) != 4) fail($sformatf("core %0d not lowered to 4", core));
    end
    if (int'(vreg_taken[0]) != vmin_table[12]) fail("rail 0 lowered during the droop hold");
    count_before = vreg_req_count[0];

    // A raise that needs no more voltage goes ahead of the held decrease
    $display("[%0d] core %0d raised to 6 while the decrease waits", cycle, RAISED);
    level_of[RAISED] = 6;
    set_targets(level_of);
    wait_clock_request(RAISED, 2000, level, waited);
    if (level != 6) begin
      fail($sformatf(
           "core %0d not raised during the droop hold (request level %0d after %0d cycles)",
           RAISED,
           level,
           waited
           ));
    end else begin
      $display("[%0d] core %0d raised %0d cycles after its target, limit %0d", cycle, RAISED,
               waited, RAISE_LATENCY + PHASE_WAIT + 1);
      if (waited > RAISE_LATENCY + PHASE_WAIT + 1) begin
        fail($sformatf("raise took %0d cycles, limit %0d", waited, RAISE_LATENCY + PHASE_WAIT + 1));
      end
    end
    step(400);
    if (vreg_req_count[0] != count_before) fail("regulator request during the droop hold");

    // The decrease follows once the hold ends
    $display("[%0d] droop hold released", cycle);
    droop_hold[HELD] <= 1'b0;
    wait_quiet();
    check_settled("after the hold");
  endtask

  // Set one cap of one core; a source of 0 is the thermal cap, 1 the droop cap, 2 the idle cap
  // and 3 the software ceiling
  task automatic set_cap(int source, int core, int level);
    level_t [NUM_CORES-1:0] caps;
    case (source)
      0: caps = thermal_cap.cap;
      1: caps = droop_cap.cap;
      2: caps = idle_cap.cap;
      default: caps = cfg.sw_ceiling;
    endcase
    caps[core] = level_t'(level);
    case (source)
      0: thermal_cap.cap <= caps;
      1: droop_cap.cap <= caps;
      2: idle_cap.cap <= caps;
      default: cfg.sw_ceiling <= caps;
    endcase
  endtask

  // Lift every cap and ceiling, then wait for the raised cores to settle
  task automatic lift_caps();
    $display("[%0d] caps lifted", cycle);
    @(posedge clk);
    thermal_cap.cap <= '1;
    droop_cap.cap <= '1;
    idle_cap.cap <= '1;
    cfg.sw_ceiling <= '1;
    step(1);
    wait_quiet();
    check_settled("caps lifted");
  endtask

  task automatic test_init_caps();
    localparam int THERMAL = 0;
    localparam int DROOP = 1;
    localparam int MID = 2;
    localparam int IN_SLEW = 3;
    localparam int SLOW = 4;
    localparam int ABOVE = 5;
    localparam int IDLE = 6;
    localparam int CEILING = 7;
    int level;
    int waited;
    int before_done;
    int capped_at_enable[6] = '{THERMAL, DROOP, IN_SLEW, ABOVE, IDLE, CEILING};

    preset_devices();
    dut_reset();

    // Caps present at the first enable
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      int base = rail * RAIL_CORES;
      @(posedge clk);
      set_cap(0, base + THERMAL, 3 + rail % 2);
      @(posedge clk);
      set_cap(1, base + DROOP, 4 - rail % 2);
      @(posedge clk);
      set_cap(0, base + ABOVE, INIT_LEVEL + 4);
      @(posedge clk);
      set_cap(2, base + IDLE, 2);
      @(posedge clk);
      set_cap(3, base + CEILING, 5);
      clk_latency[base+SLOW] = CLK_TIMEOUT - 10;
    end
    step(50);
    $display("[%0d] enable with thermal, droop, idle and software caps on every rail", cycle);
    start_check = 1'b1;
    start_checked = 0;
    enable();

    // A droop cap lowered during the full-range slew
    while (!(vreg_req[0] && vreg_ack[0])) step(1);
    step(100);
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      @(posedge clk);
      set_cap(1, rail * RAIL_CORES + IN_SLEW, 2);
    end
    $display("[%0d] droop caps lowered during the slew wait", cycle);

    // A thermal cap lowered on rail 0 while its core's initial request is in flight
    while (!clkgen_req[MID]) step(1);
    step(2);
    @(posedge clk);
    set_cap(0, MID, 1);
    $display("[%0d] core %0d thermal cap lowered to 1 during its initial request", cycle, MID);
    wait_clock_request(MID, 4 * CLK_TIMEOUT, level, waited);
    before_done = !opstate.init_done;
    if (level != init_rule_q[MID]) begin
      fail($sformatf("core %0d lowered to %0d, initial level under its caps %0d", MID, level,
                     init_rule_q[MID]));
    end else if (!before_done) begin
      fail($sformatf("core %0d lowered only after the initialization", MID));
    end else begin
      $display("[%0d] core %0d lowered to %0d during the initialization", cycle, MID, level);
    end

    wait_init();
    #1;

    // Every core was checked when its rail started sequencing
    start_check = 1'b0;
    if (start_checked != NUM_CORES) begin
      fail($sformatf("%0d cores checked when their rails started sequencing, not %0d",
                     start_checked, NUM_CORES));
    end

    // Cores capped before the enable or during the slew went to 0 in the voltage step
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      int base = rail * RAIL_CORES;
      foreach (capped_at_enable[index]) begin
        if (!zeroed[base+capped_at_enable[index]]) begin
          fail($sformatf("core %0d not lowered to 0 in the voltage step",
                         base + capped_at_enable[index]));
        end
      end
      if (zeroed[base+MID] || zeroed[base+SLOW]) begin
        fail($sformatf("rail %0d core without a cap lowered in the voltage step", rail));
      end
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      if (init_req_count[core] != 1) fail($sformatf("core %0d has no initial request", core));
    end
    $display("[%0d] %0d initial requests checked, %0d off the rule", cycle,
             init_req_count.sum(), init_mismatch_count);
    wait_quiet();
    check_settled("init under caps");

    // Lift the caps, and the first sequences raise the capped cores
    lift_caps();
  endtask

  task automatic test_init_faults();
    localparam int STUCK_CORE = RAIL_CORES + 2;
    localparam int DOWN_CORE = 1;
    localparam int RAISED_CORE = RAIL_CORES - 1;
    int count_before;
    int rail_requests;
    int level_of[NUM_CORES];

    preset_devices();
    dut_reset();
    $display("[%0d] rail 0 regulator and core %0d clock generator never acknowledge", cycle,
             STUCK_CORE);
    vreg_mode[0] = MODE_NEVER;
    clk_mode[STUCK_CORE] = MODE_NEVER;
    step(20);
    enable();

    // The initial regulator request of rail 0 times out, and no clock of the rail is set
    while (!status.vreg_timeout[0]) step(1);
    $display("[%0d] rail 0 timed out in its voltage step", cycle);
    rail_requests = 0;
    for (int core = 0; core < RAIL_CORES; core++) rail_requests += clk_req_count[core];
    if (rail_requests != 0) fail("clock request on rail 0 before its voltage step");

    // The initial clock request of the stuck core times out, and rail 1 finishes regardless
    while (!status.clk_timeout[STUCK_CORE]) step(1);
    $display("[%0d] core %0d timed out in its clock step", cycle, STUCK_CORE);
    step(500);
    rail_requests = 0;
    for (int core = 0; core < RAIL_CORES; core++) rail_requests += clk_req_count[core];
    if (rail_requests != 0) fail("clock request on the faulted rail 0");
    if (int'(opstate.ceiling[STUCK_CORE]) != 15) begin
      fail($sformatf("core %0d ceiling %0d after a timeout, not 15", STUCK_CORE,
                     opstate.ceiling[STUCK_CORE]));
    end
    if (opstate.init_done) fail("init_done high while rail 0 is faulted in its voltage step");

    // Repair both devices and clear, so rail 0 initializes and the core gets its level again
    $display("[%0d] devices repaired, faults cleared", cycle);
    vreg_mode[0] = MODE_NORMAL;
    clk_mode[STUCK_CORE] = MODE_NORMAL;
    count_before = vreg_req_count[0];
    clear_faults();
    step(3);
    if ((vreg_req_count[0] != count_before + 1) || (int'(vreg_code[0]) != vmin_table[15])) begin
      fail("initial regulator request of rail 0 not re-issued");
    end
    wait_init();
    wait_quiet();
    check_settled("init after clear");

    // A decrease that times out while a sequence of its rail waits in the frequency-down phase
    $display("[%0d] rail 0 lowered to 3, silent core %0d to 2, core %0d raised to 8", cycle,
             DOWN_CORE, RAISED_CORE);
    clk_mode[DOWN_CORE] = MODE_NEVER;
    foreach (level_of[core]) level_of[core] = (core < RAIL_CORES) ? 3 : tgt[core];
    level_of[DOWN_CORE] = 2;
    level_of[RAISED_CORE] = 8;
    set_targets(level_of);
    while (!status.clk_timeout[DOWN_CORE]) step(1);
    $display("[%0d] core %0d timed out", cycle, DOWN_CORE);
    step(2000);
    if (int'(opstate.ceiling[DOWN_CORE]) != INIT_LEVEL) begin
      fail($sformatf("core %0d ceiling %0d, not %0d", DOWN_CORE, opstate.ceiling[DOWN_CORE],
                     INIT_LEVEL));
    end
    if (code_level(clk_taken[RAISED_CORE]) != 8) begin
      fail($sformatf("core %0d at level %0d beside the faulted core, not 8", RAISED_CORE,
                     code_level(clk_taken[RAISED_CORE])));
    end

    // The rail comes down only to the voltage of the faulted core's ceiling
    level_of[RAISED_CORE] = 3;
    set_targets(level_of);
    wait_quiet();
    if (int'(vreg_taken[0]) != vmin_table[INIT_LEVEL]) begin
      fail($sformatf("rail 0 at code %0d with a faulted core of ceiling %0d, expected %0d",
                     vreg_taken[0], INIT_LEVEL, vmin_table[INIT_LEVEL]));
    end else begin
      $display("[%0d] rail 0 held at code %0d for the faulted core", cycle, vreg_taken[0]);
    end
    clk_mode[DOWN_CORE] = MODE_NORMAL;
    clear_faults();
    wait_quiet();
    check_settled("after the decrease fault");
  endtask

  task automatic test_init_volt_caps();
    localparam int ABOVE = 0;
    localparam int DROOP = 1;
    localparam int IDLE = 2;
    localparam int TRIP = 3;
    localparam int CEILING = 4;
    localparam int FREE = 5;
    int level;
    int waited;
    int rail_requests;

    preset_devices();
    dut_reset();
    $display("[%0d] rail 0 regulator never acknowledges, caps on three cores of each rail", cycle);
    vreg_mode[0] = MODE_NEVER;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      int base = rail * RAIL_CORES;
      @(posedge clk);
      set_cap(0, base + ABOVE, INIT_LEVEL + 4);
      @(posedge clk);
      set_cap(1, base + DROOP, 3);
      @(posedge clk);
      set_cap(2, base + IDLE, 2);
    end
    step(20);
    start_check = 1'b1;
    start_checked = 0;
    enable();

    // The capped cores go to 0 while rail 0 waits for its regulator, once their clock channels
    // have passed the restart guard
    step(60 + CLK_TIMEOUT);
    for (int core = 0; core < RAIL_CORES; core++) begin
      int expected = (core == ABOVE) || (core == DROOP) || (core == IDLE);
      if (zeroed[core] != expected[0]) begin
        fail($sformatf("core %0d lowered to 0 in the voltage step: %0b, expected %0b", core,
                       zeroed[core], expected[0]));
      end
      if (expected[0] && (code_level(clk_taken[core]) != 0)) begin
        fail($sformatf("core %0d at level %0d in the voltage step, not 0", core,
                       code_level(clk_taken[core])));
      end
    end
    while (!status.vreg_timeout[0]) step(1);
    $display("[%0d] rail 0 timed out in its voltage step", cycle);

    // A thermal trip and a software ceiling while the fault stands
    @(posedge clk);
    set_cap(0, TRIP, 0);
    wait_clock_request(TRIP, 8, level, waited);
    if (level != 0) begin
      fail($sformatf("core %0d sent %0d within %0d cycles of its trip, not 0", TRIP, level,
                     waited));
    end else begin
      $display("[%0d] core %0d sent 0 %0d cycles after its trip", cycle, TRIP, waited);
    end
    @(posedge clk);
    set_cap(3, CEILING, 5);
    wait_clock_request(CEILING, 10, level, waited);
    if (level != 0) begin
      fail($sformatf("core %0d sent %0d within %0d cycles of its ceiling, not 0", CEILING, level,
                     waited));
    end else begin
      $display("[%0d] core %0d sent 0 %0d cycles after its ceiling", cycle, CEILING, waited);
    end

    // Nothing else moves on rail 0 while its regulator is faulted
    step(500);
    rail_requests = 0;
    for (int core = 0; core < RAIL_CORES; core++) rail_requests += clk_req_count[core];
    if (rail_requests != 5) begin
      fail($sformatf("%0d clock requests on the faulted rail 0, not 5", rail_requests));
    end
    if (clk_req_count[FREE] != 0) fail("uncapped core of rail 0 moved in the voltage step");
    if (opstate.init_done) fail("init_done high while rail 0 is faulted in its voltage step");

    // Repair and clear, then the lowered cores rise through the ramp limiter
    $display("[%0d] regulator repaired, fault cleared", cycle);
    vreg_mode[0] = MODE_NORMAL;
    clear_faults();
    wait_init();
    step(2);
    start_check = 1'b0;
    if (start_checked != NUM_CORES) begin
      fail($sformatf("%0d cores checked when their rails started sequencing, not %0d",
                     start_checked, NUM_CORES));
    end
    wait_quiet();
    check_settled("init after the voltage step");

    lift_caps();
  endtask

  // The loop is enabled this many cycles after reset, once the effective-target pipeline holds
  // the caps
  localparam int ENABLE_AFTER = 8;

  // Reset with some acknowledges held high; returns in the first cycle after reset
  task automatic reset_with_acks(logic [NUM_RAILS-1:0] vreg_held, logic [NUM_CORES-1:0] clk_held);
    preset_devices();
    vreg_ack_force = vreg_held;
    clk_ack_force  = clk_held;
    rst_n <= 1'b0;
    enabled = 1'b0;
    cfg.loop_en <= 1'b0;
    for (int rail = 0; rail < NUM_RAILS; rail++) init_ack_cycle[rail] = -1;
    init_seen = '0;
    zeroed = '0;
    step(4);
    rst_n <= 1'b1;
    #1;
  endtask

  // Follow one channel from the first cycle after reset; return the cycle number (1 is the
  // first) of the first timeout fault, or 0, enable the loop and drop the held acknowledge after
  // drop_after cycles
  task automatic follow_held_ack(bit regulator, int index, int limit, int drop_after,
                                 output int fault_at, output int request_at);
    fault_at   = 0;
    request_at = 0;
    for (int count = 1; count <= limit; count++) begin
      logic timeout_bit;
      logic stray_bit;
      logic request;
      timeout_bit = regulator ? status.vreg_timeout[index] : status.clk_timeout[index];
      stray_bit = regulator ? status.vreg_stray[index] : status.clk_stray[index];
      request = regulator ? vreg_req[index] : clkgen_req[index];
      if (stray_bit) fail($sformatf("cycle %0d after reset: stray fault", count));
      if (timeout_bit && (fault_at == 0)) fault_at = count;
      if (request && (request_at == 0)) request_at = count;
      if (count == ENABLE_AFTER) enable();
      if (count == drop_after) begin
        if (regulator) vreg_ack_force[index] = 1'b0;
        else clk_ack_force[index] = 1'b0;
      end
      @(posedge clk);
      #1;
    end
  endtask

  task automatic test_ack_at_reset();
    int fault_at;
    int request_at;
    logic [NUM_RAILS-1:0] no_rails = '0;
    logic [NUM_CORES-1:0] no_cores = '0;
    logic [NUM_RAILS-1:0] one_rail = '0;
    logic [NUM_CORES-1:0] one_core = '0;
    int counts_before[NUM_CORES];

    // A clock acknowledge held from reset times out and the core counts as done
    $display("[%0d] core 0 clock acknowledge high from reset", cycle);
    one_core[0] = 1'b1;
    reset_with_acks(no_rails, one_core);
    follow_held_ack(1'b0, 0, CLK_TIMEOUT + 20, 0, fault_at, request_at);
    if (fault_at != CLK_TIMEOUT + 1) begin
      fail($sformatf("core 0 timeout fault seen in cycle %0d after reset, expected %0d", fault_at,
                     CLK_TIMEOUT + 1));
    end
    if (request_at != 0) fail($sformatf("core 0 requested in cycle %0d with its ack high", request_at));
    wait_init();
    for (int core = 1; core < NUM_CORES; core++) begin
      if (int'(opstate.level[core]) != INIT_LEVEL)
        fail($sformatf("core %0d at level %0d after init", core, opstate.level[core]));
    end
    if (!status.clk_timeout[0] || status.clk_stray[0]) fail("core 0 fault bits wrong after init");
    $display("[%0d] acknowledge dropped, fault cleared", cycle);
    clk_ack_force[0] = 1'b0;
    step(5);
    clear_faults();
    wait_quiet();
    check_settled("core 0 after its held acknowledge");

    // A regulator acknowledge held from reset times out and holds the rail in its voltage step
    $display("[%0d] rail 0 regulator acknowledge high from reset", cycle);
    one_rail[0] = 1'b1;
    foreach (counts_before[core]) counts_before[core] = clk_req_count[core];
    reset_with_acks(one_rail, no_cores);
    follow_held_ack(1'b1, 0, VREG_TIMEOUT + 20, 0, fault_at, request_at);
    if (fault_at != VREG_TIMEOUT + 1) begin
      fail($sformatf("rail 0 timeout fault seen in cycle %0d after reset, expected %0d", fault_at,
                     VREG_TIMEOUT + 1));
    end
    if (request_at != 0) fail($sformatf("rail 0 requested in cycle %0d with its ack high", request_at));
    step(wait_cycles(vmin_table[15]) + 2000);
    if (opstate.init_done) fail("init_done high with rail 0 faulted in its voltage step");
    for (int rail = 1; rail < NUM_RAILS; rail++) begin
      if (!rail_running[rail]) fail($sformatf("rail %0d not in normal sequencing", rail));
    end
    for (int core = 0; core < RAIL_CORES; core++) begin
      if (clk_req_count[core] != counts_before[core]) fail($sformatf("core %0d of rail 0 sent a clock request", core));
    end
    $display("[%0d] acknowledge dropped, fault cleared", cycle);
    vreg_ack_force[0] = 1'b0;
    step(5);
    clear_faults();
    wait_init();
    wait_quiet();
    check_settled("rail 0 after its held acknowledge");

    // Acknowledges that drop within the timeout set no fault and delay the first request
    $display("[%0d] core 1 and rail %0d acknowledges high from reset for half the timeout", cycle,
             NUM_RAILS - 1);
    one_rail = '0;
    one_core = '0;
    one_rail[NUM_RAILS-1] = 1'b1;
    one_core[1] = 1'b1;
    reset_with_acks(one_rail, one_core);
    fork
      begin
        int fault_vreg;
        int request_vreg;
        follow_held_ack(1'b1, NUM_RAILS - 1, VREG_TIMEOUT + 20, VREG_TIMEOUT / 2, fault_vreg,
                        request_vreg);
        if (fault_vreg != 0) fail($sformatf("rail %0d timeout fault in cycle %0d", NUM_RAILS - 1,
                                           fault_vreg));
        if ((request_vreg != 0) && (request_vreg <= VREG_TIMEOUT / 2))
          fail($sformatf("rail %0d requested in cycle %0d with its ack high", NUM_RAILS - 1,
                         request_vreg));
      end
      begin
        int fault_clk;
        int request_clk;
        follow_held_ack(1'b0, 1, CLK_TIMEOUT + 20, CLK_TIMEOUT / 2, fault_clk, request_clk);
        if (fault_clk != 0) fail($sformatf("core 1 timeout fault in cycle %0d", fault_clk));
      end
    join
    wait_init();
    wait_quiet();
    check_settled("after acknowledges dropped within the timeout");
  endtask

  // Clear a channel's faults while its acknowledge is still high; return the cycle after the
  // clear (1 is the first) in which the timeout fault is seen again, or 0
  task automatic clear_with_ack_high(bit regulator, int index, int limit, output int fault_at);
    logic ack_now;
    fault_at = 0;
    ack_now = regulator ? vreg_ack[index] : clkgen_ack[index];
    if (!ack_now) fail("acknowledge low before the clear");
    clear_faults();
    #1;
    for (int count = 1; count <= limit; count++) begin
      logic timeout_bit;
      logic stray_bit;
      logic request;
      timeout_bit = regulator ? status.vreg_timeout[index] : status.clk_timeout[index];
      stray_bit = regulator ? status.vreg_stray[index] : status.clk_stray[index];
      request = regulator ? vreg_req[index] : clkgen_req[index];
      if (stray_bit) fail($sformatf("cycle %0d after the clear: stray fault", count));
      if (request) fail($sformatf("cycle %0d after the clear: request with the ack high", count));
      if (timeout_bit && (fault_at == 0)) fault_at = count;
      @(posedge clk);
      #1;
    end
  endtask

  task automatic test_ack_clear_high();
    int fault_at;
    int request_at;
    longint start;
    logic [NUM_RAILS-1:0] no_rails = '0;
    logic [NUM_CORES-1:0] no_cores = '0;
    logic [NUM_RAILS-1:0] one_rail = '0;
    logic [NUM_CORES-1:0] one_core = '0;

    // Clock acknowledge held from reset, cleared twice while still high
    $display("[%0d] core 0 clock acknowledge high from reset", cycle);
    one_core[0] = 1'b1;
    reset_with_acks(no_rails, one_core);
    follow_held_ack(1'b0, 0, CLK_TIMEOUT + 20, 0, fault_at, request_at);
    if (fault_at != CLK_TIMEOUT + 1) fail($sformatf("core 0 first timeout fault in cycle %0d", fault_at));
    wait_init();
    for (int round = 1; round <= 2; round++) begin
      $display("[%0d] core 0 fault cleared with its acknowledge high, round %0d", cycle, round);
      clear_with_ack_high(1'b0, 0, CLK_TIMEOUT + 20, fault_at);
      $display("[%0d] core 0 timeout fault back in cycle %0d after the clear", cycle, fault_at);
      if (fault_at != CLK_TIMEOUT + 1) begin
        fail($sformatf("core 0 timeout fault in cycle %0d after the clear, expected %0d", fault_at,
                       CLK_TIMEOUT + 1));
      end
    end
    $display("[%0d] acknowledge dropped, fault cleared", cycle);
    clk_ack_force[0] = 1'b0;
    step(5);
    clear_faults();
    wait_quiet();
    check_settled("core 0 after its acknowledge dropped");

    // Regulator acknowledge held from reset keeps rail 0 in its voltage step with the fault set
    $display("[%0d] rail 0 regulator acknowledge high from reset", cycle);
    one_rail[0] = 1'b1;
    reset_with_acks(one_rail, no_cores);
    follow_held_ack(1'b1, 0, VREG_TIMEOUT + 20, 0, fault_at, request_at);
    if (fault_at != VREG_TIMEOUT + 1) fail($sformatf("rail 0 first timeout fault in cycle %0d", fault_at));
    for (int round = 1; round <= 2; round++) begin
      $display("[%0d] rail 0 fault cleared with its acknowledge high, round %0d", cycle, round);
      clear_with_ack_high(1'b1, 0, VREG_TIMEOUT + 20, fault_at);
      $display("[%0d] rail 0 timeout fault back in cycle %0d after the clear", cycle, fault_at);
      if (fault_at != VREG_TIMEOUT + 1) begin
        fail($sformatf("rail 0 timeout fault in cycle %0d after the clear, expected %0d", fault_at,
                       VREG_TIMEOUT + 1));
      end
      if (opstate.init_done) fail("init_done high with rail 0's acknowledge stuck");
    end
    $display("[%0d] acknowledge dropped, fault cleared", cycle);
    vreg_ack_force[0] = 1'b0;
    step(5);
    clear_faults();
    wait_init();
    wait_quiet();
    check_settled("rail 0 after its acknowledge dropped");

    // Return-phase timeout in normal operation, cleared while the acknowledge is still high
    $display("[%0d] core 0 clock generator holds its acknowledge %0d cycles", cycle,
             4 * CLK_TIMEOUT);
    clk_mode[0] = MODE_STICKY;
    clk_hold[0] = 4 * CLK_TIMEOUT;
    tgt[0] = 9;
    set_targets(tgt);
    start = cycle;
    while (!(clkgen_req[0] && (code_level(clkgen_code[0]) == 9))) begin
      step(1);
      if (cycle - start > 5000) begin
        fail("core 0 not raised");
        return;
      end
    end
    while (clkgen_req[0]) step(1);
    start = cycle;
    while (!status.clk_timeout[0] && (cycle - start < CLK_TIMEOUT + 20)) step(1);
    if (!status.clk_timeout[0]) fail("held acknowledge set no timeout fault");
    clear_with_ack_high(1'b0, 0, CLK_TIMEOUT + 20, fault_at);
    $display("[%0d] core 0 timeout fault back in cycle %0d after the clear", cycle, fault_at);
    if (fault_at != CLK_TIMEOUT + 1) begin
      fail($sformatf("core 0 timeout fault in cycle %0d after the clear, expected %0d", fault_at,
                     CLK_TIMEOUT + 1));
    end
    start = cycle;
    while (clkgen_ack[0] && (cycle - start < 4 * CLK_TIMEOUT)) step(1);
    if (clkgen_ack[0]) fail("clock generator did not drop its acknowledge");
    $display("[%0d] acknowledge dropped, fault cleared", cycle);
    clk_mode[0] = MODE_NORMAL;
    step(5);
    clear_faults();
    wait_quiet();
    check_settled("core 0 after its held acknowledge dropped");
  endtask

  // Follow one channel from the first cycle after reset (1 is the first) and drive its
  // acknowledge from the testbench: high from reset if high_at_reset, then toggled at each cycle
  // of toggle_at (0 ends the list). Returns the first cycle with a timeout fault and the first
  // with the request high, or 0. Enables the loop after ENABLE_AFTER cycles.
  task automatic follow_guard(bit regulator, int index, int limit, int toggle_at[4],
                              output int fault_at, output int request_at);
    logic level;
    fault_at   = 0;
    request_at = 0;
    level = regulator ? vreg_ack_force[index] : clk_ack_force[index];
    for (int count = 1; count <= limit; count++) begin
      logic timeout_bit;
      logic stray_bit;
      logic request;
      foreach (toggle_at[step_index]) begin
        if (toggle_at[step_index] == count) begin
          level = !level;
          if (regulator) vreg_ack_force[index] = level;
          else clk_ack_force[index] = level;
        end
      end
      timeout_bit = regulator ? status.vreg_timeout[index] : status.clk_timeout[index];
      stray_bit = regulator ? status.vreg_stray[index] : status.clk_stray[index];
      request = regulator ? vreg_req[index] : clkgen_req[index];
      if (stray_bit) fail($sformatf("cycle %0d after reset: stray fault", count));
      if (timeout_bit && (fault_at == 0)) fault_at = count;
      if (request && (request_at == 0)) request_at = count;
      if (count == ENABLE_AFTER) enable();
      @(posedge clk);
      #1;
    end
  endtask

  task automatic test_guard_drop();
    localparam int CLK_DROP = CLK_TIMEOUT / 2;
    localparam int VREG_DROP = VREG_TIMEOUT / 2;
    localparam int VREG_RISE = VREG_DROP + VREG_TIMEOUT / 2;
    localparam int VREG_FALL = VREG_RISE + 5;
    logic [NUM_RAILS-1:0] one_rail = '0;
    logic [NUM_CORES-1:0] one_core = '0;
    int clk_toggles[4] = '{CLK_DROP, 0, 0, 0};
    int vreg_toggles[4] = '{VREG_DROP, VREG_RISE, VREG_FALL, 0};

    // Core 0 is capped, so it is sent level 0 as soon as its channel is ready
    set_cap(1, 0, 3);
    one_rail[0] = 1'b1;
    one_core[0] = 1'b1;
    $display("[%0d] rail 0 and core 0 acknowledges high from reset, dropped in the guard", cycle);
    reset_with_acks(one_rail, one_core);
    fork
      begin
        int fault_at;
        int request_at;
        follow_guard(1'b1, 0, VREG_FALL + VREG_TIMEOUT + 20, vreg_toggles, fault_at, request_at);
        $display("[%0d] rail 0 first request in cycle %0d after reset", cycle, request_at);
        if (fault_at != 0) fail($sformatf("rail 0 timeout fault in cycle %0d", fault_at));
        if (request_at != VREG_FALL + VREG_TIMEOUT + 1) begin
          fail($sformatf("rail 0 first request in cycle %0d, expected %0d", request_at,
                         VREG_FALL + VREG_TIMEOUT + 1));
        end
      end
      begin
        int fault_at;
        int request_at;
        follow_guard(1'b0, 0, CLK_DROP + CLK_TIMEOUT + 20, clk_toggles, fault_at, request_at);
        $display("[%0d] core 0 first request in cycle %0d after reset", cycle, request_at);
        if (fault_at != 0) fail($sformatf("core 0 timeout fault in cycle %0d", fault_at));
        if (request_at != CLK_DROP + CLK_TIMEOUT + 1) begin
          fail($sformatf("core 0 first request in cycle %0d, expected %0d", request_at,
                         CLK_DROP + CLK_TIMEOUT + 1));
        end
      end
    join
    wait_init();
    wait_quiet();
    check_settled("after acknowledges waited out");
  endtask

  task automatic test_guard_stuck();
    localparam int CLK_RISE = 30;
    localparam int VREG_RISE = 60;
    logic [NUM_RAILS-1:0] no_rails = '0;
    logic [NUM_CORES-1:0] no_cores = '0;
    int clk_toggles[4] = '{CLK_RISE, 0, 0, 0};
    int vreg_toggles[4] = '{VREG_RISE, 0, 0, 0};

    $display("[%0d] rail 0 and core 0 acknowledges rise in the guard and stay high", cycle);
    reset_with_acks(no_rails, no_cores);
    fork
      begin
        int fault_at;
        int request_at;
        follow_guard(1'b1, 0, VREG_RISE + VREG_TIMEOUT + 20, vreg_toggles, fault_at, request_at);
        $display("[%0d] rail 0 timeout fault in cycle %0d after reset", cycle, fault_at);
        if (fault_at != VREG_RISE + VREG_TIMEOUT) begin
          fail($sformatf("rail 0 timeout fault in cycle %0d, expected %0d", fault_at,
                         VREG_RISE + VREG_TIMEOUT));
        end
        if (request_at != 0) fail($sformatf("rail 0 requested in cycle %0d", request_at));
      end
      begin
        int fault_at;
        int request_at;
        follow_guard(1'b0, 0, CLK_RISE + CLK_TIMEOUT + 20, clk_toggles, fault_at, request_at);
        $display("[%0d] core 0 timeout fault in cycle %0d after reset", cycle, fault_at);
        if (fault_at != CLK_RISE + CLK_TIMEOUT) begin
          fail($sformatf("core 0 timeout fault in cycle %0d, expected %0d", fault_at,
                         CLK_RISE + CLK_TIMEOUT));
        end
        if (request_at != 0) fail($sformatf("core 0 requested in cycle %0d", request_at));
      end
    join

    // Rail 0 stays in its voltage step, the other rails initialize
    step(wait_cycles(vmin_table[15]) + 2000);
    if (!status.vreg_timeout[0] || !status.clk_timeout[0]) fail("timeout faults not held");
    if ((status.vreg_stray != '0) || (status.clk_stray != '0)) fail("stray fault set");
    if (opstate.init_done) fail("init_done high with rail 0 faulted in its voltage step");
    for (int rail = 1; rail < NUM_RAILS; rail++) begin
      if (!rail_running[rail]) fail($sformatf("rail %0d not in normal sequencing", rail));
    end
    if ((vreg_req_count[0] != 0) || (clk_req_count[0] != 0)) fail("request with the ack high");

    $display("[%0d] acknowledges dropped, faults cleared", cycle);
    vreg_ack_force[0] = 1'b0;
    clk_ack_force[0]  = 1'b0;
    step(5);
    clear_faults();
    wait_init();
    wait_quiet();
    check_settled("after the stuck acknowledges dropped");
  endtask

  // Reset the block alone in the middle of a request, devices keep their state
  task automatic warm_reset();
    rst_n <= 1'b0;
    enabled = 1'b0;
    cfg.loop_en <= 1'b0;
    for (int rail = 0; rail < NUM_RAILS; rail++) init_ack_cycle[rail] = -1;
    init_seen = '0;
    zeroed = '0;
    step(4);
    rst_n <= 1'b1;
    #1;
  endtask

  // Follow one channel after a reset that cut its request: the device acknowledges the cut
  // request late, and the first request must come a full timeout after that acknowledge drops
  task automatic follow_cut(bit regulator, int index, int limit, output int rise_at,
                            output int fall_at, output int request_at);
    rise_at = 0;
    fall_at = 0;
    request_at = 0;
    for (int count = 1; count <= limit; count++) begin
      logic ack_now;
      logic request;
      ack_now = regulator ? vreg_ack[index] : clkgen_ack[index];
      request = regulator ? vreg_req[index] : clkgen_req[index];
      if (ack_now && (rise_at == 0)) rise_at = count;
      if (!ack_now && (rise_at != 0) && (fall_at == 0)) fall_at = count;
      if (request && (request_at == 0)) request_at = count;
      if (count == ENABLE_AFTER) enable();
      @(posedge clk);
      #1;
    end
  endtask

  task automatic test_guard_late_finish();
    int rise_at;
    int fall_at;
    int request_at;
    longint start;

    start_up();

    // Regulator: a decrease cut by the reset and finished 40 cycles after its request
    vreg_mode[0] = MODE_LATE;
    vreg_latency[0] = 40;
    set_all_targets(2);
    start = cycle;
    while (!vreg_req[0]) begin
      step(1);
      if (cycle - start > 5000) begin
        fail("rail 0 not lowered");
        return;
      end
    end
    step(5);
    $display("[%0d] reset in the middle of rail 0's decrease to code %0d", cycle, vreg_code[0]);
    warm_reset();
    follow_cut(1'b1, 0, 400, rise_at, fall_at, request_at);
    $display("[%0d] late acknowledge in cycles %0d to %0d, first request in cycle %0d", cycle,
             rise_at, fall_at - 1, request_at);
    if ((rise_at == 0) || (fall_at == 0)) fail("regulator did not finish the cut request");
    if (request_at != fall_at + VREG_TIMEOUT + 1) begin
      fail($sformatf("rail 0 first request in cycle %0d, expected %0d", request_at,
                     fall_at + VREG_TIMEOUT + 1));
    end
    if ((status.vreg_timeout | status.vreg_stray) != '0) fail("rail fault from the late acknowledge");

    // The reset set the targets back to the initial level
    wait_init();
    set_targets(tgt);
    wait_quiet();
    check_settled("after the regulator's late finish");

    // Clock generator: a capped core, so its first request follows the guard at once
    vreg_mode[0] = MODE_NORMAL;
    clk_mode[1] = MODE_LATE;
    clk_latency[1] = 60;
    @(posedge clk);
    set_cap(1, 1, 3);
    tgt[1] = 1;
    set_targets(tgt);
    start = cycle;
    while (!clkgen_req[1]) begin
      step(1);
      if (cycle - start > 5000) begin
        fail("core 1 not lowered");
        return;
      end
    end
    step(5);
    $display("[%0d] reset in the middle of core 1's decrease to level %0d", cycle,
             code_level(clkgen_code[1]));
    warm_reset();
    follow_cut(1'b0, 1, 300, rise_at, fall_at, request_at);
    $display("[%0d] late acknowledge in cycles %0d to %0d, first request in cycle %0d", cycle,
             rise_at, fall_at - 1, request_at);
    if ((rise_at == 0) || (fall_at == 0)) fail("clock generator did not finish the cut request");
    if (request_at != fall_at + CLK_TIMEOUT + 1) begin
      fail($sformatf("core 1 first request in cycle %0d, expected %0d", request_at,
                     fall_at + CLK_TIMEOUT + 1));
    end
    if ((status.clk_timeout | status.clk_stray) != '0) fail("core fault from the late acknowledge");
    wait_init();
    set_targets(tgt);
    wait_quiet();
    check_settled("after the clock generator's late finish");
  endtask

  // vhigh resets to the top code, so the voltage in force reads it until a clean handshake
  task automatic test_vhigh_reset();
    int wrong = 0;
    int count = 0;
    longint acked_at = -1;
    logic [NUM_RAILS-1:0] no_rails = '0;
    logic [NUM_CORES-1:0] no_cores = '0;

    $display("[%0d] rail 0 never acknowledges its first request", cycle);
    vreg_mode[0] = MODE_NEVER;
    reset_with_acks(no_rails, no_cores);
    while (!status.vreg_timeout[0] || (count < VREG_TIMEOUT + 100)) begin
      count++;
      if (count == ENABLE_AFTER) enable();
      if ((acked_at < 0) && vreg_req[NUM_RAILS-1] && vreg_ack[NUM_RAILS-1]) acked_at = count;
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (((rail == 0) || (acked_at < 0) || (count <= acked_at + 10))
            && (int'(opstate.vforce[rail]) != TOP_VCODE * 200)) begin
          wrong++;
          if (wrong < 5) begin
            fail($sformatf("cycle %0d after reset: rail %0d vforce %0d, expected %0d", count,
                           rail, opstate.vforce[rail], TOP_VCODE * 200));
          end
        end
      end
      @(posedge clk);
      #1;
    end
    $display("[%0d] %0d cycles checked, rail %0d acknowledged in cycle %0d, %0d wrong", cycle,
             count, NUM_RAILS - 1, acked_at, wrong);
    if (vreg_req_count[0] == 0) fail("rail 0 sent no request");
    if (acked_at < 0) fail($sformatf("rail %0d did not acknowledge", NUM_RAILS - 1));

    $display("[%0d] regulator repaired, fault cleared", cycle);
    vreg_mode[0] = MODE_NORMAL;
    clear_faults();
    wait_init();
    wait_quiet();
    check_settled("after the repaired regulator");
  endtask

  // Software floor and ceiling reach committed after three cycles, a target after four
  task automatic test_floor_latency();
    level_t [NUM_CORES-1:0] limits;
    level_t [NUM_CORES-1:0] levels;
    int seen[8];
    start_up();

    $display("[%0d] core 0 floor 0 to 10 and ceiling 15 to 5 in one write", cycle);
    @(posedge clk);
    limits = cfg.sw_floor;
    limits[0] = 4'd10;
    cfg.sw_floor <= limits;
    limits = cfg.sw_ceiling;
    limits[0] = 4'd5;
    cfg.sw_ceiling <= limits;
    for (int index = 0; index < 8; index++) begin
      #1;
      seen[index] = int'(opstate.committed[0]);
      @(posedge clk);
    end
    for (int index = 0; index < 8; index++) begin
      int expected = (index < 3) ? INIT_LEVEL : 5;
      if (seen[index] != expected) begin
        fail($sformatf("cycle %0d after the write: committed %0d, expected %0d", index,
                       seen[index], expected));
      end
    end
    $display("[%0d] committed after the write: %0d %0d %0d %0d %0d", cycle, seen[0], seen[1],
             seen[2], seen[3], seen[4]);
    cfg.sw_floor <= '0;
    cfg.sw_ceiling <= '1;
    wait_quiet();
    check_settled("limits lifted");

    $display("[%0d] core 0 target 6 to 9", cycle);
    @(posedge clk);
    levels = target.level;
    for (int core = 0; core < NUM_CORES; core++) levels[core] = level_t'(tgt[core]);
    levels[0] = 4'd9;
    tgt[0] = 9;
    target.level <= levels;
    target.valid <= 1'b1;
    for (int index = 0; index < 8; index++) begin
      #1;
      seen[index] = int'(opstate.committed[0]);
      @(posedge clk);
      target.valid <= 1'b0;
    end
    for (int index = 0; index < 8; index++) begin
      int expected = (index < 4) ? INIT_LEVEL : 9;
      if (seen[index] != expected) begin
        fail($sformatf("cycle %0d after target.valid: committed %0d, expected %0d", index,
                       seen[index], expected));
      end
    end
    $display("[%0d] committed after the target: %0d %0d %0d %0d %0d", cycle, seen[0], seen[1],
             seen[2], seen[3], seen[4]);
    wait_quiet();
    check_settled("target raised");
  endtask

  // The voltage in force reads the top regulator code from the first cycle after reset
  task automatic test_vforce_reset();
    int wrong = 0;
    int checked = 0;
    logic [NUM_RAILS-1:0] no_rails = '0;
    logic [NUM_CORES-1:0] no_cores = '0;
    start_up();
    set_all_targets(2);
    wait_quiet();
    check_settled("low start");

    $display("[%0d] reset, loop enabled %0d cycles after it", cycle, ENABLE_AFTER);
    for (int core = 0; core < NUM_CORES; core++) tgt[core] = INIT_LEVEL;
    reset_with_acks(no_rails, no_cores);
    while (vreg_req == '0) begin
      if (checked + 1 == ENABLE_AFTER) enable();
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (int'(opstate.vforce[rail]) != TOP_VCODE * 200) begin
          wrong++;
          if (wrong < 5) begin
            fail($sformatf("cycle %0d after reset: rail %0d vforce %0d, expected %0d", checked + 1,
                           rail, opstate.vforce[rail], TOP_VCODE * 200));
          end
        end
      end
      checked++;
      @(posedge clk);
      #1;
    end
    $display("[%0d] %0d cycles before the first request checked, %0d wrong", cycle, checked, wrong);
    if (wrong != 0) fail($sformatf("vforce wrong in %0d rail cycles", wrong));
    wait_init();
    wait_quiet();
    check_settled("after reset");
  endtask

  // Lower one core of a rail at every offset against the start of a sequence on that rail, so
  // that some decrease is issued in the cycle in which FREQ_DOWN could end
  task automatic test_freq_down_race();
    int level_of[NUM_CORES];
    start_up();
    foreach (level_of[core]) level_of[core] = 4;
    set_targets(level_of);
    wait_quiet();
    check_settled("base");
    for (int offset = 0; offset < 30; offset++) begin
      level_of[1] = 5;
      set_targets(level_of);
      step(offset);
      level_of[2] = 3;
      set_targets(level_of);
      wait_quiet();
      check_settled($sformatf("offset %0d", offset));
      level_of[1] = 4;
      level_of[2] = 4;
      set_targets(level_of);
      wait_quiet();
    end
    check_settled("after the sweep");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "init";
    $display("[0] test %s, %0d cores on %0d rails", test_name, NUM_CORES, NUM_RAILS);

    // Reference table, configuration and idle inputs
    for (int level = 0; level < NUM_LEVELS; level++) begin
      vmin_table[level] = 100 + 8 * level;
      cfg.op_vmin[level] = vcode_t'(vmin_table[level]);
      cfg.op_clk_code[level] = clk_code_t'('h20 + 4 * level);
    end
    cfg.loop_en = 1'b0;
    cfg.init_level = level_t'(INIT_LEVEL);
    cfg.slew_step = slew_t'(SLEW);
    cfg.settle = timer_t'(SETTLE);
    cfg.vreg_timeout = timer_t'(VREG_TIMEOUT);
    cfg.clk_timeout = timer_t'(CLK_TIMEOUT);
    cfg.sw_floor = '0;
    cfg.sw_ceiling = '1;
    cfg.vreg_fault_clr = '0;
    cfg.clk_fault_clr = '0;
    target.valid = 1'b0;
    target.level = '0;
    target.budget = '0;
    target.reason = '0;
    thermal_cap.cap = '1;
    droop_cap.cap = '1;
    idle_cap.cap = '1;
    ramp.grant = '0;
    grant_by_test = '0;
    grant_force = '0;
    droop_hold = '0;
    vreg_preset = '0;
    vreg_stray = '0;
    clk_preset = '0;
    clk_stray = '0;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      vreg_mode[rail] = MODE_NORMAL;
      vreg_latency[rail] = 6;
      vreg_hold[rail] = 0;
      vreg_preset_code[rail] = '0;
      last_vreg_req[rail] = -1;
      req_start_v[rail] = -1;
      vreg_req_count[rail] = 0;
      init_ack_cycle[rail] = -1;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      clk_mode[core] = MODE_NORMAL;
      clk_latency[core] = 20;
      clk_hold[core] = 0;
      clk_preset_code[core] = 8'h20;
      tgt[core] = INIT_LEVEL;
      ramp_delay[core] = 1;
      ramp_count[core] = 0;
      grant_cycle[core] = -100;
      last_clk_req[core] = -1;
      req_start_c[core] = -1;
      clk_req_count[core] = 0;
      init_req_count[core] = 0;
      slow_cap_d1[core] = 15;
      slow_cap_d2[core] = 15;
      slow_cap_d3[core] = 15;
      init_rule_q[core] = INIT_LEVEL;
    end
    vreg_ack_seen = '0;
    clk_ack_seen = '0;
    init_seen = '0;
    step(2);

    case (test_name)
      "init": test_init();
      "raise_lower": test_raise_lower();
      "cap_in_slew": test_cap_in_slew();
      "vreg_no_ack": test_vreg_no_ack();
      "clk_late_ack": test_clk_late_ack();
      "reset_mid": test_reset_mid();
      "stray_ack": test_stray_ack();
      "random": test_random();
      "init_wait": test_init_wait();
      "vforce_down": test_vforce_down();
      "clk_ack_hold": test_clk_ack_hold();
      "idle_latency": test_idle_latency();
      "cap_at_grant": test_cap_at_grant();
      "hold_raise": test_hold_raise();
      "init_caps": test_init_caps();
      "init_faults": test_init_faults();
      "init_volt_caps": test_init_volt_caps();
      "replace_queued": test_replace_queued();
      "ack_at_reset": test_ack_at_reset();
      "ack_clear_high": test_ack_clear_high();
      "floor_latency": test_floor_latency();
      "vforce_reset": test_vforce_reset();
      "freq_down_race": test_freq_down_race();
      "guard_drop": test_guard_drop();
      "guard_stuck": test_guard_stuck();
      "guard_late_finish": test_guard_late_finish();
      "vhigh_reset": test_vhigh_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    step(10);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
