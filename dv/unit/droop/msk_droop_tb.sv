// Droop response unit testbench

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_droop_tb
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16,
    parameter int unsigned NUM_RAILS = 2
);

  localparam longint WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic warm_rst = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(8)
  ) cfg ();
  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) cap ();
  msk_droop_if #(.NUM_CORES(NUM_CORES)) droop ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) ramp ();
  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();

  logic [NUM_CORES*DROOP_W-1:0] droop_code;
  logic [NUM_CORES-1:0] clk_stretch;
  logic [NUM_CORES-1:0] issue_throttle;

  msk_droop_response #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .droop_code(droop_code),
      .clk_stretch(clk_stretch),
      .issue_throttle(issue_throttle),
      .cfg(cfg),
      .opstate(opstate),
      .cap(cap),
      .droop(droop),
      .ramp(ramp),
      .status(status)
  );

  always #5 clk = ~clk;

  // Stimulus, applied at the falling edge
  int unsigned port_code[NUM_CORES];
  int unsigned level_in[NUM_CORES];
  bit grant_in[NUM_CORES];
  logic [NUM_CORES-1:0] grant_drive;

  // Qualify every grant with the request of the same cycle, as the limiter does
  assign ramp.grant = grant_drive & ramp.req;

  // Reference model of the chapter, state of the present cycle
  int unsigned m_code[NUM_CORES];
  bit m_stretch[NUM_CORES];
  bit m_throttle[NUM_CORES];
  bit m_droop_set[NUM_CORES];
  int unsigned m_persist[NUM_CORES];
  int unsigned m_quiet_count[NUM_CORES];
  int unsigned m_cap[NUM_CORES];
  int unsigned m_escalations[NUM_CORES];
  bit m_req[NUM_CORES];
  bit m_full[NUM_CORES];
  int unsigned m_from[NUM_CORES];
  int unsigned m_to[NUM_CORES];
  bit m_rest[NUM_CORES];

  // Tallies
  int unsigned mismatches = 0;
  int unsigned grants_taken = 0;
  int unsigned grants_withdrawn = 0;
  int unsigned grants_refused = 0;
  int unsigned crossing_grants = 0;
  int unsigned caps_kept = 0;
  int unsigned withdrawals = 0;
  int unsigned throttles_kept = 0;
  int unsigned requests_raised = 0;
  int unsigned cap_requests = 0;
  int unsigned throttle_requests = 0;
  bit model_on = 1'b0;

  // Port codes of the cycle that ends
  int unsigned port_code_q[NUM_CORES];

  // Step table of the ramp chapter
  int unsigned ramp_step[NUM_LEVELS];

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[%0d] ERROR watchdog expired in %s", cycle, test_name);
      $display("TEST FAILED");
      $finish;
    end
  end

  // One reset cycle, throttle and cap kept by a reset of the block alone
  function automatic void model_reset(bit warm);
    for (int c = 0; c < NUM_CORES; c++) begin
      m_code[c] = 0;
      m_stretch[c] = 1'b0;
      m_throttle[c] = warm && m_throttle[c];
      m_droop_set[c] = 1'b0;
      m_persist[c] = 0;
      m_quiet_count[c] = 0;
      m_cap[c] = warm ? m_cap[c] : 15;
      m_escalations[c] = 0;
      m_req[c] = 1'b0;
      m_full[c] = 1'b0;
      m_from[c] = 0;
      m_to[c] = 0;
      m_rest[c] = 1'b0;
    end
  endfunction

  // Request as the limiter sees it, withdrawn in a cycle that is not quiet
  function automatic bit model_request(int c);
    int unsigned st;
    int unsigned sr;
    int unsigned tt;
    int unsigned tr;
    bit quiet;
    st = cfg.stretch_threshold;
    sr = cfg.stretch_release;
    tt = cfg.throttle_threshold;
    tr = cfg.throttle_release;
    quiet = m_code[c] < st && m_code[c] < sr && m_code[c] < tt && m_code[c] < tr;
    return m_req[c] && quiet;
  endfunction

  // Compare the outputs of the cycle that ends with the model
  function automatic void compare_outputs();
    for (int c = 0; c < NUM_CORES; c++) begin
      bit bad;
      bit active;
      bit req_expected;
      active = m_stretch[c] || m_throttle[c] || m_cap[c] != 15;
      req_expected = model_request(c);
      bad = (clk_stretch[c] != m_stretch[c]) || (issue_throttle[c] != m_throttle[c]) ||
          (int'(cap.cap[c]) != m_cap[c]) || (int'(droop.escalations[c]) != m_escalations[c]) ||
          (status.droop_set[c] != m_droop_set[c]) || (ramp.req[c] != req_expected) ||
          (droop.hold[c] != m_stretch[c]) || (droop.active[c] != active);
      if (req_expected) begin
        bad = bad || (ramp.full[c] != m_full[c]) || (int'(ramp.from_level[c]) != m_from[c]) ||
            (int'(ramp.to_level[c]) != m_to[c]);
      end
      if (bad) begin
        mismatches++;
        if (mismatches <= 20) begin
          fail($sformatf(
               "core %0d: stretch %0b/%0b throttle %0b/%0b cap %0d/%0d esc %0d/%0d req %0b/%0b full %0b/%0b from %0d/%0d to %0d/%0d (design/model)",
               c,
               clk_stretch[c],
               m_stretch[c],
               issue_throttle[c],
               m_throttle[c],
               cap.cap[c],
               m_cap[c],
               droop.escalations[c],
               m_escalations[c],
               ramp.req[c],
               req_expected,
               ramp.full[c],
               m_full[c],
               ramp.from_level[c],
               m_from[c],
               ramp.to_level[c],
               m_to[c]
               ));
        end
      end
    end
  endfunction

  // Step the model on the inputs of the cycle that ends
  function automatic void model_step();
    int unsigned st;
    int unsigned sr;
    int unsigned tt;
    int unsigned tr;
    int unsigned persist;
    int unsigned release_time;
    st = cfg.stretch_threshold;
    sr = cfg.stretch_release;
    tt = cfg.throttle_threshold;
    tr = cfg.throttle_release;
    persist = cfg.droop_persist;
    release_time = cfg.droop_release;
    for (int c = 0; c < NUM_CORES; c++) begin
      bit quiet;
      bit live;
      bit withdraw;
      bit stretch_next;
      bit granted;
      bit effective;
      bit escalate;
      bit due;
      bit throttle_now;
      int unsigned cap_now;
      int unsigned lower;
      int unsigned level;
      level = opstate.level[c];
      throttle_now = m_throttle[c];
      cap_now = m_cap[c];
      quiet = m_code[c] < st && m_code[c] < sr && m_code[c] < tt && m_code[c] < tr;
      live = model_request(c);
      stretch_next = m_code[c] >= st || m_code[c] >= tt || (m_stretch[c] && m_code[c] >= sr);
      granted = live && grant_drive[c];
      effective = granted && quiet;
      withdraw = m_req[c] && !live;
      if (grant_drive[c] && !live) grants_refused++;
      escalate = m_stretch[c] && m_persist[c] >= persist;
      due = quiet && m_quiet_count[c] >= release_time && !m_req[c] && !m_rest[c] &&
          (m_throttle[c] || m_cap[c] != 15);
      if (withdraw) withdrawals++;
      if (granted) begin
        if (effective) grants_taken++;
        else grants_withdrawn++;
      end

      // Next state
      m_droop_set[c] = stretch_next && !m_stretch[c];
      m_throttle[c]  = (m_code[c] >= tt) || (m_throttle[c] && !(effective && m_full[c]));
      if (escalate) begin
        lower = (m_cap[c] < level) ? m_cap[c] : level;
        m_cap[c] = (lower == 0) ? 0 : lower - 1;
        if (m_escalations[c] < 255) m_escalations[c]++;
      end else if (effective && !m_full[c]) begin
        m_cap[c]++;
      end
      m_persist[c] = (m_stretch[c] && m_persist[c] < persist) ? m_persist[c] + 1 : 0;
      if (!quiet || effective) m_quiet_count[c] = 0;
      else if (m_quiet_count[c] < release_time) m_quiet_count[c]++;
      m_rest[c] = withdraw;
      if (due) begin
        requests_raised++;
        m_req[c]  = 1'b1;
        m_full[c] = throttle_now;
        if (throttle_now) begin
          m_from[c] = level;
          m_to[c]   = level;
          throttle_requests++;
        end else begin
          m_from[c] = cap_now + 1;
          m_to[c]   = cap_now + 1;
          cap_requests++;
        end
      end else if (granted || withdraw) begin
        m_req[c] = 1'b0;
      end
      m_stretch[c] = stretch_next;
      m_code[c] = port_code_q[c];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (warm_rst) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          if (issue_throttle[c] != m_throttle[c] || int'(cap.cap[c]) != m_cap[c]) begin
            mismatches++;
            fail($sformatf(
                 "core %0d: throttle %0b cap %0d in a reset of the block alone, model %0b %0d",
                 c,
                 issue_throttle[c],
                 cap.cap[c],
                 m_throttle[c],
                 m_cap[c]
                 ));
          end
        end
      end
      model_reset(warm_rst);
    end else if (model_on) begin
      compare_outputs();
      for (int c = 0; c < NUM_CORES; c++) port_code_q[c] = droop_code[c*DROOP_W+:DROOP_W];
      model_step();
    end
  end

  // Drive one cycle of inputs at the falling edge
  task automatic drive();
    logic [NUM_CORES*DROOP_W-1:0] codes;
    level_t [NUM_CORES-1:0] levels;
    logic [NUM_CORES-1:0] grants;
    @(negedge clk);
    for (int c = 0; c < NUM_CORES; c++) begin
      codes[c*DROOP_W+:DROOP_W] = droop_t'(port_code[c]);
      levels[c] = level_t'(level_in[c]);
      grants[c] = grant_in[c];
    end
    droop_code = codes;
    opstate.level = levels;
    grant_drive = grants;
  endtask

  task automatic idle(int count);
    for (int c = 0; c < NUM_CORES; c++) grant_in[c] = 1'b0;
    repeat (count) drive();
  endtask

  task automatic configure(int unsigned st, int unsigned sr, int unsigned tt, int unsigned tr,
                           int unsigned persist, int unsigned release_time);
    cfg.stretch_threshold = droop_t'(st);
    cfg.stretch_release = droop_t'(sr);
    cfg.throttle_threshold = droop_t'(tt);
    cfg.throttle_release = droop_t'(tr);
    cfg.droop_persist = timer_t'(persist);
    cfg.droop_release = timer_t'(release_time);
  endtask

  task automatic dut_reset(bit warm = 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    warm_rst = warm;
    model_on = 1'b1;
    idle(3);
    rst_n = 1'b1;
    warm_rst = 1'b0;
  endtask

  // Wait for a request of one core, with a limit
  task automatic wait_request(int core, int limit, output bit seen);
    int waited = 0;
    for (int c = 0; c < NUM_CORES; c++) grant_in[c] = 1'b0;
    while (!ramp.req[core] && waited < limit) begin
      drive();
      waited++;
    end
    seen = ramp.req[core];
  endtask

  // Grant one core's request in the next cycle
  task automatic grant_now(int core);
    grant_in[core] = 1'b1;
    drive();
    grant_in[core] = 1'b0;
  endtask

  // Bring a core to a waiting throttle request, or a waiting cap request below 15
  task automatic throttle_request(int core, int release_time, output bit seen);
    port_code[core] = 12;
    idle(4);
    port_code[core] = 0;
    wait_request(core, release_time + 10, seen);
    if (!seen || !ramp.full[core]) fail($sformatf("core %0d raised no throttle request", core));
  endtask

  // A crossing k cycles after the request rose and a grant j cycles after the crossing
  task automatic test_release_withdraw();
    localparam int CORE = 3;
    localparam int RELEASE = 12;
    localparam int PAIRS = 2 * 2 * 3 * 10;
    int unsigned crossings[2] = '{6, 12};
    configure(8, 6, 10, 8, 40, RELEASE);
    dut_reset();
    idle(5);
    for (int depth = 0; depth < 2; depth++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int cross_at = 0; cross_at < 3; cross_at++) begin
          for (int grant_at = 0; grant_at < 10; grant_at++) begin
            bit seen;
            bit loud_threshold;
            int unsigned cap_start;
            int unsigned throttle_start;
            int unsigned cap_expected;
            bit throttle_expected;
            string what;
            loud_threshold = (crossings[depth] >= 10);
            what = $sformatf(
                "%s request, crossing to code %0d %0d cycles after it rose, grant %0d cycles after the crossing",
                (kind == 0) ? "throttle" : "cap",
                crossings[depth],
                cross_at,
                grant_at
            );
            if (kind == 0) begin
              throttle_request(CORE, RELEASE, seen);
            end else begin
              // Escalate once under stretch alone and wait for the cap request
              level_in[CORE]  = 9;
              port_code[CORE] = 9;
              idle(50);
              port_code[CORE] = 0;
              wait_request(CORE, RELEASE + 10, seen);
              if (!seen || ramp.full[CORE]) fail($sformatf("%s: no cap request", what));
            end
            cap_start = cap.cap[CORE];
            throttle_start = issue_throttle[CORE];

            // Present the crossing for one cycle
            idle(cross_at);
            port_code[CORE] = crossings[depth];
            grant_in[CORE] = (grant_at == 0);
            drive();
            grant_in[CORE] = 1'b0;
            port_code[CORE] = 0;
            #1;

            // A grant in the crossing cycle is taken, since the code is not yet registered
            if (grant_at == 0) begin
              if (!ramp.grant[CORE]) fail($sformatf("%s: grant refused in the crossing cycle", what));
              else crossing_grants++;
              idle(1);
              #1;
              if (kind == 0 && issue_throttle[CORE])
                fail($sformatf("%s: throttle not released by the crossing-cycle grant", what));
              if (kind == 1 && cap.cap[CORE] != cap_start + 1)
                fail($sformatf("%s: cap %0d after the crossing-cycle grant", what, cap.cap[CORE]));
              if (ramp.req[CORE]) fail($sformatf("%s: request high after the grant", what));
              idle(1);
            end else begin
              idle(grant_at - 1);
              grant_in[CORE] = 1'b1;
              drive();
              grant_in[CORE] = 1'b0;
              #1;
              if (ramp.grant[CORE]) fail($sformatf("%s: grant taken after the crossing", what));
              if (grant_at <= 2) idle(2 - grant_at);
            end

            // Stretch and throttle from a threshold crossing two cycles after it
            #1;
            if (grant_at <= 2 && loud_threshold && !(clk_stretch[CORE] && issue_throttle[CORE]))
              fail($sformatf("%s: stretch %0b throttle %0b two cycles after the crossing",
                             what, clk_stretch[CORE], issue_throttle[CORE]));
            idle(2);
            cap_expected = (kind == 1 && grant_at == 0) ? cap_start + 1 : cap_start;
            throttle_expected = loud_threshold || (throttle_start && !(kind == 0 && grant_at == 0));
            if (cap.cap[CORE] != cap_expected || issue_throttle[CORE] != throttle_expected) begin
              fail($sformatf(
                   "%s: cap %0d to %0d, expected %0d, throttle %0d to %0b, expected %0b",
                   what,
                   cap_start,
                   cap.cap[CORE],
                   cap_expected,
                   throttle_start,
                   issue_throttle[CORE],
                   throttle_expected
                   ));
            end

            // A withdrawn step is requested again and taken
            if (grant_at != 0) begin
              wait_request(CORE, RELEASE + 10, seen);
              if (!seen) fail($sformatf("%s: step not requested again", what));
              grant_now(CORE);
              idle(2);
            end

            // Release the rest, one grant at a time
            while (issue_throttle[CORE] || cap.cap[CORE] != 15) begin
              wait_request(CORE, RELEASE + 10, seen);
              if (!seen) begin
                fail($sformatf("%s: release stopped at cap %0d", what, cap.cap[CORE]));
                break;
              end
              grant_now(CORE);
              idle(2);
            end
          end
        end
      end
    end
    $display("[%0d] %0d grants taken, %0d withdrawals, %0d grants refused, %0d in the crossing cycle",
             cycle, grants_taken, withdrawals, grants_refused, crossing_grants);
    if (withdrawals < PAIRS - 12) fail($sformatf("only %0d withdrawals", withdrawals));
    if (grants_withdrawn != 0) fail("a grant reached a request in a cycle that is not quiet");
    if (crossing_grants != 12) fail($sformatf("%0d crossing-cycle grants taken, expected 12",
                                              crossing_grants));
    if (grants_refused < PAIRS - 12) fail($sformatf("only %0d grants refused", grants_refused));
  endtask

  // Throttle and cap through a reset of the block alone, released only through grants
  task automatic test_warm_throttle();
    localparam int RELEASE = 6;
    bit seen;
    bit throttled[NUM_CORES];
    int unsigned capped[NUM_CORES];
    configure(8, 6, 10, 8, 40, RELEASE);
    dut_reset();
    idle(5);

    // Lower the cap of the third quarter, throttled or not, by stretch that lasts
    for (int c = NUM_CORES / 2; c < 3 * NUM_CORES / 4; c++) begin
      level_in[c]  = 9 + c % 4;
      port_code[c] = (c % 2 == 0) ? 9 : 12;
    end
    idle(100);
    for (int c = NUM_CORES / 2; c < 3 * NUM_CORES / 4; c++) port_code[c] = 0;

    // Throttle half the cores, a quarter still crossing when the reset starts
    for (int c = 0; c < NUM_CORES / 2; c++) port_code[c] = 12;
    idle(4);
    for (int c = 0; c < NUM_CORES / 4; c++) port_code[c] = 0;
    idle(RELEASE - 2);
    for (int c = 0; c < NUM_CORES; c++) begin
      throttled[c] = issue_throttle[c];
      capped[c] = cap.cap[c];
      if (throttled[c] != (c < NUM_CORES / 2 || (c < 3 * NUM_CORES / 4 && c % 2 == 1)))
        fail($sformatf("core %0d: throttle not set up", c));
      if ((capped[c] < 15) != (c >= NUM_CORES / 2 && c < 3 * NUM_CORES / 4))
        fail($sformatf("core %0d: cap %0d not set up", c, capped[c]));
    end
    dut_reset(1'b1);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (issue_throttle[c] != throttled[c])
        fail($sformatf("core %0d: throttle %0b after a reset of the block alone, before %0b", c,
                       issue_throttle[c], throttled[c]));
      else if (throttled[c]) throttles_kept++;
      if (cap.cap[c] != capped[c])
        fail($sformatf("core %0d: cap %0d after a reset of the block alone, before %0d", c,
                       cap.cap[c], capped[c]));
      else if (capped[c] < 15) caps_kept++;
    end

    // Nothing is released without a grant
    for (int c = 0; c < NUM_CORES; c++) port_code[c] = 0;
    idle(100);
    for (int c = 0; c < 3 * NUM_CORES / 4; c++) begin
      if (issue_throttle[c] != throttled[c])
        fail($sformatf("core %0d released without a grant", c));
      if (cap.cap[c] != capped[c]) fail($sformatf("core %0d cap raised without a grant", c));
      if (!ramp.req[c] || ramp.full[c] != throttled[c])
        fail($sformatf("core %0d waits with no release request", c));
    end

    // Throttle first, then the cap one level per grant
    for (int c = 0; c < 3 * NUM_CORES / 4; c++) begin
      int unsigned steps = 0;
      if (throttled[c]) begin
        grant_now(c);
        idle(1);
        if (issue_throttle[c]) fail($sformatf("core %0d still throttled after its grant", c));
        if (cap.cap[c] != capped[c]) fail($sformatf("core %0d cap moved with throttle", c));
      end
      while (cap.cap[c] != 15) begin
        int unsigned cap_before;
        cap_before = cap.cap[c];
        wait_request(c, RELEASE + 10, seen);
        if (!seen || ramp.full[c]) begin
          fail($sformatf("core %0d: no cap request at cap %0d", c, cap_before));
          break;
        end
        grant_now(c);
        idle(1);
        steps++;
        if (cap.cap[c] != cap_before + 1)
          fail($sformatf("core %0d: cap %0d after a grant at %0d", c, cap.cap[c], cap_before));
      end
      if (steps != 15 - capped[c])
        fail($sformatf("core %0d: %0d cap grants from %0d", c, steps, capped[c]));
    end

    // A power-on reset clears throttle
    for (int c = 0; c < NUM_CORES / 2; c++) port_code[c] = 12;
    idle(4);
    dut_reset(1'b0);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (issue_throttle[c]) fail($sformatf("core %0d throttled after a power-on reset", c));
      if (cap.cap[c] != 15) fail($sformatf("core %0d capped after a power-on reset", c));
    end
    for (int c = 0; c < NUM_CORES; c++) port_code[c] = 0;
    idle(20);
    $display("[%0d] %0d throttles and %0d caps kept through the reset of the block alone", cycle,
             throttles_kept, caps_kept);
    if (throttles_kept != NUM_CORES / 2 + NUM_CORES / 8)
      fail("throttle not kept on every throttled core");
    if (caps_kept != NUM_CORES / 4) fail("cap not kept on every capped core");
  endtask

  // Every cap raise from 0 to 15 is charged nothing by the ramp chapter's step formula
  task automatic test_cap_charge();
    localparam int CORE = 5;
    int unsigned charged = 0;
    int unsigned raises = 0;
    bit seen;
    configure(8, 6, 10, 8, 0, 3);
    dut_reset();
    idle(5);
    level_in[CORE]  = 15;
    port_code[CORE] = 12;
    idle(40);
    if (cap.cap[CORE] != 0) fail($sformatf("cap %0d after the droop, expected 0", cap.cap[CORE]));
    port_code[CORE] = 0;
    level_in[CORE]  = 0;
    do begin
      int unsigned step;
      wait_request(CORE, 20, seen);
      if (!seen) break;
      step = ramp.full[CORE] ? ramp_step[ramp.to_level[CORE]] :
          ((ramp_step[ramp.to_level[CORE]] > ramp_step[ramp.from_level[CORE]]) ?
           ramp_step[ramp.to_level[CORE]] - ramp_step[ramp.from_level[CORE]] : 0);
      if (ramp.full[CORE]) begin
        $display("[%0d] throttle release at level %0d, step %0d", cycle, ramp.from_level[CORE],
                 step);
        if (step != ramp_step[level_in[CORE]]) fail("throttle release without its whole step");
      end else begin
        raises++;
        charged += step;
        if (step != 0) begin
          fail($sformatf(
               "cap raise from %0d is charged %0d, expected 0 (levels %0d to %0d)",
               cap.cap[CORE],
               step,
               ramp.from_level[CORE],
               ramp.to_level[CORE]
               ));
        end
      end
      grant_now(CORE);
      idle(2);
    end while (issue_throttle[CORE] || cap.cap[CORE] != 15);
    $display("[%0d] %0d cap raises charged %0d in all, cap %0d", cycle, raises, charged,
             cap.cap[CORE]);
    if (raises != 15) fail($sformatf("%0d cap raises, expected 15", raises));
  endtask

  // Random codes, levels, grants and register changes against the model
  task automatic test_random();
    int unsigned delay[NUM_CORES];
    configure(8, 6, 10, 8, 30, 12);
    dut_reset();
    for (int c = 0; c < NUM_CORES; c++) delay[c] = 0;
    for (int t = 0; t < 60000; t++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if ($urandom_range(99, 0) < 4) port_code[c] = $urandom_range(15, 0);
        else if ($urandom_range(99, 0) < 10) port_code[c] = $urandom_range(5, 0);
        if ($urandom_range(999, 0) == 0) level_in[c] = $urandom_range(15, 0);
        grant_in[c] = 1'b0;
        if (ramp.req[c] && !ramp.grant[c]) begin
          if (delay[c] == 0) begin
            grant_in[c] = 1'b1;
            delay[c] = $urandom_range(12, 0);
          end else begin
            delay[c]--;
          end
        end
      end
      if ($urandom_range(4999, 0) == 0) begin
        configure($urandom_range(12, 4), $urandom_range(12, 3), $urandom_range(14, 6),
                  $urandom_range(14, 5), $urandom_range(60, 0), $urandom_range(20, 0));
      end
      drive();
    end
    $display("[%0d] %0d requests (%0d throttle, %0d cap), %0d grants taken, %0d withdrawals, %0d grants without effect",
             cycle, requests_raised, throttle_requests, cap_requests, grants_taken, withdrawals,
             grants_withdrawn);
    if (grants_taken < 100 || withdrawals < 10 || cap_requests < 50) begin
      fail("random traffic too thin");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("[0] test %s, %0d cores", test_name, NUM_CORES);
    for (int level = 0; level < NUM_LEVELS; level++)
    ramp_step[level] = 300 * (level + 1) * (level + 1);
    for (int c = 0; c < NUM_CORES; c++) begin
      port_code[c] = 0;
      level_in[c]  = 15;
      grant_in[c]  = 1'b0;
    end
    droop_code = '0;
    opstate.level = '1;
    grant_drive = '0;
    for (int c = 0; c < NUM_CORES; c++) m_throttle[c] = 1'b0;
    model_reset(1'b0);
    configure(15, 15, 15, 15, 16'hFFFF, 16'hFFFF);

    case (test_name)
      "release_withdraw": test_release_withdraw();
      "cap_charge": test_cap_charge();
      "warm_throttle": test_warm_throttle();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    idle(10);
    $display("[%0d] %0d mismatching cycles against the model", cycle, mismatches);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
