// Rail model unit testbench

module tb_rail #(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
);
  import msk_pkg::*;

  localparam int unsigned MAX_REPORTS = 12;

  logic clk;
  logic rst_n = 1'b0;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) cfg_if ();
  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est_if ();
  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate_if ();
  msk_railstate_if #(.NUM_RAILS(NUM_RAILS)) rail_if ();
  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status_if ();

  msk_rail_model #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if),
      .est(est_if),
      .opstate(opstate_if),
      .rail(rail_if),
      .status(status_if)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Stimulus of one cycle
  logic [3:0] stim_rst;
  logic [3:0] stim_window_done;
  logic [3:0] stim_enable;
  logic [3:0] stim_apply;
  logic [RM_HORIZON_W-1:0] stim_horizon;
  logic [NUM_RAILS*RAIL_CURRENT_W-1:0] stim_current;
  logic [NUM_RAILS*VRAIL_W-1:0] stim_vforce;
  logic [NUM_RAILS*RM_TERMS*RM_COEF_W-1:0] stim_coef;
  logic [NUM_CORES*LEVEL_W-1:0] stim_ceiling;
  logic [NUM_LEVELS*VCODE_W-1:0] stim_vmin;

  // Expected outputs of one cycle
  logic [3:0] exp_check;
  logic [NUM_RAILS-1:0] exp_valid;
  logic [NUM_RAILS*VRAIL_W-1:0] exp_voltage;
  logic [NUM_RAILS*VDIFF_W-1:0] exp_droop;
  logic [NUM_RAILS*VDIFF_W-1:0] exp_margin;
  logic [NUM_RAILS-1:0] exp_overflow;
  logic [3:0] exp_pending;

  int errors = 0;
  int cycle = 0;
  int checked = 0;
  int valid_pulses = 0;
  int overflow_pulses = 0;
  int seen_fd;
  string case_name;
  string build_dir;
  string case_dir;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0d] MISMATCH %s", cycle, text);
  endfunction

  // Read stimulus lines up to and including the next cycle
  function automatic bit read_cycle(int fd);
    string kind;
    int code;
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) return 1'b0;
      case (kind)
        "c": code = $fscanf(fd, "%h\n", stim_coef);
        "g": code = $fscanf(fd, "%h\n", stim_ceiling);
        "m": code = $fscanf(fd, "%h\n", stim_vmin);
        "s": begin
          code = $fscanf(
              fd,
              "%h %h %h %h %h %h %h\n",
              stim_rst,
              stim_window_done,
              stim_enable,
              stim_apply,
              stim_horizon,
              stim_current,
              stim_vforce
          );
          if (code != 7) $fatal(1, "short stimulus line at cycle %0d", cycle);
          return 1'b1;
        end
        default: $fatal(1, "unknown stimulus line '%s' at cycle %0d", kind, cycle);
      endcase
      if (code != 1) $fatal(1, "short '%s' line at cycle %0d", kind, cycle);
    end
  endfunction

  // Drive the inputs of one cycle
  task automatic apply_cycle();
    rst_n = stim_rst[0];
    est_if.window_done = stim_window_done[0];
    est_if.window_close = 1'b0;
    est_if.rail_current = stim_current;
    cfg_if.rm_enable = stim_enable[0];
    cfg_if.rm_apply = stim_apply[0];
    cfg_if.rm_horizon = stim_horizon;
    cfg_if.rm_coef = stim_coef;
    cfg_if.op_vmin = stim_vmin;
    opstate_if.vforce = stim_vforce;
    opstate_if.ceiling = stim_ceiling;
  endtask

  // Compare every output with the expected line
  task automatic compare();
    logic signed [VDIFF_W-1:0] seen;
    logic signed [VDIFF_W-1:0] want;
    if (rail_if.valid !== exp_valid)
      fail($sformatf("valid %b, expected %b", rail_if.valid, exp_valid));
    if (status_if.rm_overflow_set !== exp_overflow)
      fail($sformatf("rm_overflow_set %b, expected %b", status_if.rm_overflow_set, exp_overflow));
    if (rail_if.apply_pending !== exp_pending[0])
      fail($sformatf("apply_pending %b, expected %b", rail_if.apply_pending, exp_pending[0]));
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (rail_if.voltage[r] !== exp_voltage[r*VRAIL_W+:VRAIL_W])
        fail($sformatf(
             "rail %0d voltage %0d, expected %0d",
             r,
             rail_if.voltage[r],
             exp_voltage[r*VRAIL_W+:VRAIL_W]
             ));
      seen = rail_if.droop[r];
      want = exp_droop[r*VDIFF_W+:VDIFF_W];
      if (seen !== want) fail($sformatf("rail %0d droop %0d, expected %0d", r, seen, want));
      seen = rail_if.margin[r];
      want = exp_margin[r*VDIFF_W+:VDIFF_W];
      if (seen !== want) fail($sformatf("rail %0d margin %0d, expected %0d", r, seen, want));
    end
  endtask

  // Log the outputs of every valid pulse and overflow pulse
  task automatic log_outputs();
    logic signed [VDIFF_W-1:0] droop;
    logic signed [VDIFF_W-1:0] margin;
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (rail_if.valid[r] === 1'b1) begin
        valid_pulses++;
        droop  = rail_if.droop[r];
        margin = rail_if.margin[r];
        $fdisplay(seen_fd, "v %0d %0d %0d %0d %0d", cycle, r, rail_if.voltage[r], droop, margin);
      end
      if (status_if.rm_overflow_set[r] === 1'b1) begin
        overflow_pulses++;
        $fdisplay(seen_fd, "o %0d %0d", cycle, r);
      end
    end
  endtask

  initial begin
    int stim_fd;
    int exp_fd;
    int code;
    int max_cycles;
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "+case= is required");
    if (!$value$plusargs("build_dir=%s", build_dir)) $fatal(1, "+build_dir= is required");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40000;
    case_dir = {build_dir, "/rail/", case_name};
    $display("tb_rail: case %s, %0d cores on %0d rails", case_name, NUM_CORES, NUM_RAILS);

    stim_fd = $fopen({case_dir, "/stim"}, "r");
    exp_fd  = $fopen({case_dir, "/exp"}, "r");
    seen_fd = $fopen({case_dir, "/seen"}, "w");
    if (stim_fd == 0 || exp_fd == 0 || seen_fd == 0) $fatal(1, "cannot open files in %s", case_dir);

    // Inputs that the rail model does not read
    est_if.window_close = 1'b0;
    est_if.activity = '0;
    est_if.leakage = '0;
    est_if.power = '0;
    est_if.current = '0;
    est_if.level = '0;
    est_if.gated = '0;
    est_if.rail_power = '0;
    est_if.rail_vavg = '0;
    est_if.rail_scale = '0;
    est_if.rail_recip = '0;
    est_if.pkg_power = '0;
    opstate_if.level = '0;
    opstate_if.committed = '0;
    opstate_if.core_fault = '0;
    opstate_if.setpoint = '0;
    opstate_if.vfloor = '0;
    opstate_if.rail_fault = '0;
    opstate_if.init_done = 1'b1;

    forever begin
      @(posedge clk);
      #1;
      if (!read_cycle(stim_fd)) break;
      code = $fscanf(
          exp_fd,
          "%h %h %h %h %h %h %h\n",
          exp_check,
          exp_valid,
          exp_voltage,
          exp_droop,
          exp_margin,
          exp_overflow,
          exp_pending
      );
      if (code != 7) $fatal(1, "expected file ends early at cycle %0d", cycle);
      apply_cycle();

      // Check outputs mid-cycle
      @(negedge clk);
      if (exp_check[0]) begin
        checked++;
        compare();
        log_outputs();
      end
      cycle++;
      if (cycle > max_cycles) begin
        fail("cycle watchdog expired");
        break;
      end
      if (cycle % 1000 == 0)
        $display("[%0d] running, %0d valid pulses, %0d errors", cycle, valid_pulses, errors);
    end
    $fclose(stim_fd);
    $fclose(exp_fd);
    $fclose(seen_fd);

    if (checked == 0) fail("no cycle was checked");
    if (valid_pulses == 0) fail("no valid pulse was seen");
    $display("tb_rail: %0d cycles checked, %0d valid pulses, %0d overflow pulses", checked,
             valid_pulses, overflow_pulses);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Global watchdog
  initial begin
    #(10_000_000);
    $display("TEST FAILED: simulation time watchdog");
    $finish;
  end

endmodule
