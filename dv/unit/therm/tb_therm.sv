// Thermal manager unit testbench

module tb_therm #(
    parameter int unsigned NUM_CORES = 64
);
  import msk_pkg::*;

  localparam int unsigned MAX_REPORTS = 12;

  logic clk;
  logic rst_n = 1'b0;
  logic warm_rst = 1'b0;
  temp_t [NUM_CORES-1:0] temp_code;
  logic [NUM_CORES-1:0] temp_valid;
  logic ext_hot_async = 1'b0;
  logic crit_shutdown;

  msk_cfg_if #(.NUM_CORES(NUM_CORES)) cfg_if ();
  msk_temp_if #(.NUM_CORES(NUM_CORES)) temp_if ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) cap_if ();
  msk_status_if #(.NUM_CORES(NUM_CORES)) status_if ();

  msk_thermal #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .temp_code(temp_code),
      .temp_valid(temp_valid),
      .ext_hot_async(ext_hot_async),
      .crit_shutdown(crit_shutdown),
      .cfg(cfg_if),
      .temp(temp_if),
      .cap(cap_if),
      .status(status_if)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Stimulus of one cycle
  logic stim_rst;
  logic stim_warm;
  logic [NUM_CORES-1:0] stim_valid;
  logic [NUM_CORES*TEMP_W-1:0] stim_code;
  logic stim_hot;
  logic [3:0] stim_delay;
  logic [FILT_SHIFT_W-1:0] stim_shift;
  temp_t stim_trip_limit;
  level_t stim_trip_level;
  temp_t stim_crit_limit;
  level_t stim_hot_level;
  timer_t stim_hot_hold;

  // Expected outputs, on time (0) and with the hot input resolved late (1)
  localparam int unsigned ON_TIME = 0;
  localparam int unsigned LATE = 1;
  logic [3:0] exp_check[2];
  logic [NUM_CORES*TEMP_W-1:0] exp_temp[2];
  logic [NUM_CORES-1:0] exp_trip[2];
  logic [NUM_CORES*LEVEL_W-1:0] exp_cap[2];
  logic [NUM_CORES-1:0] exp_trip_set[2];
  logic [3:0] exp_ext_hot[2];
  logic [3:0] exp_ext_hot_set[2];
  logic [3:0] exp_critical[2];
  logic [3:0] exp_critical_set[2];

  int errors = 0;
  int cycle = 0;
  int checked = 0;
  int late_matches = 0;
  int trip_pulses = 0;
  int hot_pulses = 0;
  int critical_pulses = 0;
  bit async_hot = 1'b0;
  string case_name;
  string build_dir;
  string case_dir;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0d] MISMATCH %s", cycle, text);
  endfunction

  // Read one expected line
  task automatic read_expect(int fd, int unsigned k);
    int code;
    logic [3:0] check;
    logic [NUM_CORES*TEMP_W-1:0] temp;
    logic [NUM_CORES-1:0] trip;
    logic [NUM_CORES*LEVEL_W-1:0] cap;
    logic [NUM_CORES-1:0] trip_set;
    logic [3:0] ext_hot;
    logic [3:0] ext_hot_set;
    logic [3:0] critical;
    logic [3:0] critical_set;
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h\n",
        check,
        temp,
        trip,
        cap,
        trip_set,
        ext_hot,
        ext_hot_set,
        critical,
        critical_set
    );
    if (code != 9) $fatal(1, "expected files end early at cycle %0d", cycle);
    exp_check[k] = check;
    exp_temp[k] = temp;
    exp_trip[k] = trip;
    exp_cap[k] = cap;
    exp_trip_set[k] = trip_set;
    exp_ext_hot[k] = ext_hot;
    exp_ext_hot_set[k] = ext_hot_set;
    exp_critical[k] = critical;
    exp_critical_set[k] = critical_set;
  endtask

  // Whole-cycle match against one expectation
  function automatic bit same_as(int unsigned k);
    return temp_if.temp === exp_temp[k] && temp_if.trip === exp_trip[k] &&
        cap_if.cap === exp_cap[k] && status_if.trip_set === exp_trip_set[k] &&
        temp_if.ext_hot === exp_ext_hot[k][0] && status_if.ext_hot_set === exp_ext_hot_set[k][0] &&
        temp_if.critical === exp_critical[k][0] && crit_shutdown === exp_critical[k][0] &&
        status_if.critical_set === exp_critical_set[k][0];
  endfunction

  // Report the first differing field
  task automatic report(int unsigned k);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (temp_if.temp[c] !== exp_temp[k][c*TEMP_W+:TEMP_W]) begin
        fail($sformatf(
             "core %0d temp: expected %0d, seen %0d",
             c,
             exp_temp[k][c*TEMP_W+:TEMP_W],
             temp_if.temp[c]
             ));
        return;
      end
      if (temp_if.trip[c] !== exp_trip[k][c] || status_if.trip_set[c] !== exp_trip_set[k][c]) begin
        fail($sformatf(
             "core %0d trip/trip_set: expected %b/%b, seen %b/%b",
             c,
             exp_trip[k][c],
             exp_trip_set[k][c],
             temp_if.trip[c],
             status_if.trip_set[c]
             ));
        return;
      end
      if (cap_if.cap[c] !== exp_cap[k][c*LEVEL_W+:LEVEL_W]) begin
        fail(
            $sformatf(
            "core %0d cap: expected %0d, seen %0d", c, exp_cap[k][c*LEVEL_W+:LEVEL_W], cap_if.cap[c]
            ));
        return;
      end
    end
    fail($sformatf(
         {
           "ext_hot/set %b/%b critical/crit_shutdown/set %b/%b/%b, ", "expected %b/%b %b/%b/%b"
         },
         temp_if.ext_hot,
         status_if.ext_hot_set,
         temp_if.critical,
         crit_shutdown,
         status_if.critical_set,
         exp_ext_hot[k][0],
         exp_ext_hot_set[k][0],
         exp_critical[k][0],
         exp_critical[k][0],
         exp_critical_set[k][0]
         ));
  endtask

  initial begin
    int stim_fd;
    int exp_fd;
    int late_fd;
    int code;
    int max_cycles;
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "+case= is required");
    if (!$value$plusargs("build_dir=%s", build_dir)) $fatal(1, "+build_dir= is required");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;
    async_hot = $test$plusargs("async_hot");
    case_dir  = {build_dir, "/therm/", case_name};
    $display("tb_therm: case %s, %0d cores", case_name, NUM_CORES);
    if (async_hot) $display("tb_therm: hot input driven off the edge, one cycle late accepted");

    stim_fd = $fopen({case_dir, "/stim"}, "r");
    exp_fd  = $fopen({case_dir, "/exp"}, "r");
    late_fd = $fopen({case_dir, "/exp_late"}, "r");
    if (stim_fd == 0 || exp_fd == 0 || late_fd == 0) $fatal(1, "cannot open files in %s", case_dir);

    forever begin
      @(posedge clk);
      #1;
      code = $fscanf(
          stim_fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h\n",
          stim_rst,
          stim_valid,
          stim_code,
          stim_hot,
          stim_delay,
          stim_shift,
          stim_trip_limit,
          stim_trip_level,
          stim_crit_limit,
          stim_hot_level,
          stim_hot_hold,
          stim_warm
      );
      if (code != 12) break;
      read_expect(exp_fd, ON_TIME);
      read_expect(late_fd, LATE);

      // Apply the cycle's inputs, the hot input at its own offset
      rst_n = stim_rst;
      warm_rst = stim_warm;
      temp_valid = stim_valid;
      temp_code = stim_code;
      cfg_if.filt_shift = stim_shift;
      cfg_if.trip_limit = stim_trip_limit;
      cfg_if.trip_level = stim_trip_level;
      cfg_if.crit_limit = stim_crit_limit;
      cfg_if.hot_level = stim_hot_level;
      cfg_if.hot_hold = stim_hot_hold;
      if (stim_delay <= 1) begin
        ext_hot_async = stim_hot;
      end else begin
        fork
          begin
            automatic logic value = stim_hot;
            repeat (int'(stim_delay) - 1) #1;
            ext_hot_async = value;
          end
        join_none
      end

      // Check outputs mid-cycle
      @(negedge clk);
      if (exp_check[ON_TIME][0]) begin
        checked++;
        if (!same_as(ON_TIME)) begin
          if (async_hot && same_as(LATE)) late_matches++;
          else report(ON_TIME);
        end
        trip_pulses += $countones(status_if.trip_set);
        hot_pulses += int'(status_if.ext_hot_set);
        critical_pulses += int'(status_if.critical_set);
      end
      cycle++;
      if (cycle > max_cycles) begin
        fail("cycle watchdog expired");
        break;
      end
      if (cycle % 500 == 0) $display("[%0d] running, %0d errors", cycle, errors);
    end
    $fclose(stim_fd);
    $fclose(exp_fd);
    $fclose(late_fd);

    if (checked == 0) fail("no cycle was checked");
    $display("tb_therm: %0d cycles checked, %0d matched the late hot input", checked, late_matches);
    $display("tb_therm: pulses seen: %0d trip_set, %0d ext_hot_set, %0d critical_set", trip_pulses,
             hot_pulses, critical_pulses);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Global watchdog
  initial begin
    #(5_000_000);
    $display("TEST FAILED: simulation time watchdog");
    $finish;
  end

endmodule
