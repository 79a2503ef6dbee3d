// Top-level testbench

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb
  import msk_pkg::*;
  import msk_tb_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
);

  localparam string BUILD = (NUM_CORES > 16) ? "large" : "small";

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;
  int unsigned event_count = NUM_EVENTS;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic warm_rst;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // APB4
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Cores and sensors
  logic [NUM_CORES*NUM_EVENTS*ACT_W-1:0] core_activity;
  logic [NUM_CORES*DROOP_W-1:0] droop_code;
  logic [NUM_CORES*TEMP_W-1:0] temp_code;
  logic [NUM_CORES-1:0] temp_valid;
  logic [NUM_CORES-1:0] clk_stretch;
  logic [NUM_CORES-1:0] issue_throttle;

  // Devices
  logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code;
  logic [NUM_CORES-1:0] clkgen_req;
  logic [NUM_CORES-1:0] clkgen_ack;
  logic [NUM_RAILS*VCODE_W-1:0] vreg_code;
  logic [NUM_RAILS-1:0] vreg_req;
  logic [NUM_RAILS-1:0] vreg_ack;

  // Idle handshakes
  logic [NUM_CORES-1:0] idle_req;
  logic [NUM_CORES-1:0] wake_event;
  logic [NUM_CORES-1:0] core_clk_en;
  logic [NUM_CORES-1:0] core_iso;
  logic [NUM_CORES-1:0] ret_save;
  logic [NUM_CORES-1:0] ret_save_ack;
  logic [NUM_CORES-1:0] ret_restore;
  logic [NUM_CORES-1:0] ret_restore_ack;
  logic [NUM_CORES-1:0] pwr_sw_on;
  logic [NUM_CORES-1:0] pwr_good;

  // Thermal
  logic ext_hot_async;
  logic crit_shutdown;

  // Device state seen by the models and checkers
  int unsigned rail_voltage[NUM_RAILS];
  int unsigned core_level[NUM_CORES];
  level_t [NUM_CORES-1:0] core_level_packed;
  logic [NUM_CORES-1:0] core_powered;

  msk_pmu #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .warm_rst       (warm_rst),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .core_activity  (core_activity),
      .droop_code     (droop_code),
      .temp_code      (temp_code),
      .temp_valid     (temp_valid),
      .clk_stretch    (clk_stretch),
      .issue_throttle (issue_throttle),
      .clkgen_code    (clkgen_code),
      .clkgen_req     (clkgen_req),
      .clkgen_ack     (clkgen_ack),
      .idle_req       (idle_req),
      .wake_event     (wake_event),
      .core_clk_en    (core_clk_en),
      .core_iso       (core_iso),
      .ret_save       (ret_save),
      .ret_save_ack   (ret_save_ack),
      .ret_restore    (ret_restore),
      .ret_restore_ack(ret_restore_ack),
      .pwr_sw_on      (pwr_sw_on),
      .pwr_good       (pwr_good),
      .vreg_code      (vreg_code),
      .vreg_req       (vreg_req),
      .vreg_ack       (vreg_ack),
      .ext_hot_async  (ext_hot_async),
      .crit_shutdown  (crit_shutdown)
  );

  msk_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  msk_tb_vreg #(
      .NUM_RAILS(NUM_RAILS)
  ) u_vreg (
      .clk      (clk),
      .vreg_code(vreg_code),
      .vreg_req (vreg_req),
      .vreg_ack (vreg_ack)
  );

  msk_tb_clkgen #(
      .NUM_CORES(NUM_CORES)
  ) u_clkgen (
      .clk        (clk),
      .clkgen_code(clkgen_code),
      .clkgen_req (clkgen_req),
      .clkgen_ack (clkgen_ack)
  );

  msk_tb_cores #(
      .NUM_CORES (NUM_CORES),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_cores (
      .clk           (clk),
      .level         (core_level_packed),
      .clk_enable    (core_clk_en),
      .issue_throttle(issue_throttle),
      .clk_stretch   (clk_stretch),
      .core_activity (core_activity)
  );

  msk_tb_plant #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_plant (
      .clk          (clk),
      .core_activity(core_activity),
      .rail_voltage (rail_voltage),
      .powered      (core_powered),
      .temp_code    (temp_code),
      .temp_valid   (temp_valid)
  );

  msk_tb_checks #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_checks (
      .clk           (clk),
      .rst_n         (rst_n),
      .warm_rst      (warm_rst),
      .psel          (psel),
      .penable       (penable),
      .pready        (pready),
      .pslverr       (pslverr),
      .vreg_code     (vreg_code),
      .vreg_req      (vreg_req),
      .vreg_ack      (vreg_ack),
      .clkgen_code   (clkgen_code),
      .clkgen_req    (clkgen_req),
      .clkgen_ack    (clkgen_ack),
      .clk_stretch   (clk_stretch),
      .issue_throttle(issue_throttle),
      .core_clk_en   (core_clk_en),
      .core_iso      (core_iso),
      .ret_save      (ret_save),
      .ret_restore   (ret_restore),
      .pwr_sw_on     (pwr_sw_on),
      .pwr_good      (pwr_good),
      .rail_voltage  (rail_voltage),
      .core_level    (core_level)
  );

  msk_tb_rail_plant #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_rail (
      .clk         (clk),
      .rail_voltage(rail_voltage),
      .core_power  (u_plant.core_power),
      .droop_code  (droop_code)
  );

  msk_tb_droop_check #(
      .NUM_CORES(NUM_CORES)
  ) u_droop (
      .clk           (clk),
      .rst_n         (rst_n),
      .warm_rst      (warm_rst),
      .psel          (psel),
      .penable       (penable),
      .pready        (pready),
      .pwrite        (pwrite),
      .pslverr       (pslverr),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .droop_code    (droop_code),
      .clk_stretch   (clk_stretch),
      .issue_throttle(issue_throttle),
      .clkgen_code   (clkgen_code),
      .clkgen_req    (clkgen_req),
      .clkgen_ack    (clkgen_ack)
  );

  // Connect the device models
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) rail_voltage[r] = u_vreg.voltage[r];
    for (int c = 0; c < core_count; c++) begin
      core_level[c] = u_clkgen.level[c];
      core_level_packed[c] = level_t'(u_clkgen.level[c]);
    end
  end

  assign core_powered = pwr_good;

  // Power switches and retention answer after a few cycles
  msk_tb_idle_dev #(
      .NUM_CORES(NUM_CORES)
  ) u_idle_dev (
      .clk            (clk),
      .pwr_sw_on      (pwr_sw_on),
      .ret_save       (ret_save),
      .ret_restore    (ret_restore),
      .pwr_good       (pwr_good),
      .ret_save_ack   (ret_save_ack),
      .ret_restore_ack(ret_restore_ack)
  );

  msk_tb_idle_check #(
      .NUM_CORES(NUM_CORES)
  ) u_idle (
      .clk            (clk),
      .rst_n          (rst_n),
      .warm_rst       (warm_rst),
      .psel           (psel),
      .penable        (penable),
      .pready         (pready),
      .pwrite         (pwrite),
      .pslverr        (pslverr),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pstrb          (pstrb),
      .idle_req       (idle_req),
      .wake_event     (wake_event),
      .core_clk_en    (core_clk_en),
      .core_iso       (core_iso),
      .ret_save       (ret_save),
      .ret_save_ack   (ret_save_ack),
      .ret_restore    (ret_restore),
      .ret_restore_ack(ret_restore_ack),
      .pwr_sw_on      (pwr_sw_on),
      .pwr_good       (pwr_good),
      .clkgen_code    (clkgen_code),
      .clkgen_req     (clkgen_req),
      .clkgen_ack     (clkgen_ack),
      .crit_shutdown  (crit_shutdown),
      .core_level     (core_level)
  );

  initial begin
    idle_req = '0;
    wake_event = '0;
    ext_hot_async = 1'b0;
    rst_n = 1'b0;
    warm_rst = 1'b0;
  end

  // Cycle counts
  longint unsigned cycle;
  longint unsigned since_reset;
  longint unsigned window_index;
  longint unsigned watchdog_limit;

  initial begin
    cycle = 0;
    since_reset = 0;
    window_index = 0;
    watchdog_limit = WATCHDOG_CYCLES;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  `include "msk_tb_windows.svh"
  `include "msk_tb_regs.svh"
  `include "msk_tb_steps.svh"
  `include "msk_tb_tests.svh"
  `include "msk_tb_droop_tests.svh"
  `include "msk_tb_idle_tests.svh"
  `include "msk_tb_control_tests.svh"
  `include "msk_tb_policy_tests.svh"
  `include "msk_tb_wake_tests.svh"
  `include "msk_tb_wake_therm_tests.svh"
  `include "msk_tb_reset_cases.svh"
  `include "msk_tb_pricing_cases.svh"
  `include "msk_tb_sampling_cases.svh"

  // Run the test named on the command line
  // Each test has an initial block of its own, so that Verilator compiles
  // each into a function of its own instead of one function for all tests.
  string test_name;
  bit test_ready = 1'b0;
  int unclaimed = 0;

  initial begin
    // Let the models' own initial blocks set their defaults first, because
    // the simulators order initial blocks differently
    #0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if ($value$plusargs("watchdog=%d", watchdog_limit)) begin
      $display("tb: watchdog set to %0d cycles", watchdog_limit);
    end
    $display("tb: %s build, %0d cores, %0d rails, %0d events, test %s", BUILD, NUM_CORES,
             NUM_RAILS, NUM_EVENTS, test_name);
    load_setup(test_name);
    test_ready = 1'b1;
  end

  // Tests of their own
  `define MSK_TB_TEST(NAME, CALL) \
    initial begin \
      wait (test_ready); \
      if (test_name == NAME) begin \
        CALL; \
        finish_test(); \
      end \
    end

  // Groups, whose task sets known when it runs the test
  `define MSK_TB_GROUP(RUN) \
    initial begin \
      bit known; \
      wait (test_ready); \
      RUN(test_name, known); \
      if (known) finish_test(); \
      else unclaimed++; \
    end

  `MSK_TB_TEST("smoke",        test_smoke())
  `MSK_TB_TEST("random",       test_random())
  `MSK_TB_TEST("coef_swap",    test_coef_swap())
  `MSK_TB_TEST("latency",      test_latency())
  `MSK_TB_TEST("budget_sum",   test_budget_sum())
  `MSK_TB_TEST("settle",       test_settle())
  `MSK_TB_TEST("floor",        floor_case(16'h0040))
  `MSK_TB_TEST("floor_kp0",    floor_case(16'h0000))
  `MSK_TB_TEST("vreg_noack",   test_vreg_noack())
  `MSK_TB_TEST("clk_late_ack", test_clk_late_ack())
  `MSK_TB_TEST("reset_midseq", test_reset_midseq())
  `MSK_TB_TEST("cap_in_slew",  test_cap_in_slew())
  `MSK_TB_TEST("thermal_trip", test_thermal_trip())
  `MSK_TB_TEST("mixed_rail",   test_mixed_rail())

  `MSK_TB_GROUP(run_droop_test)
  `MSK_TB_GROUP(run_idle_test)
  `MSK_TB_GROUP(run_control_test)
  `MSK_TB_GROUP(run_policy_test)
  `MSK_TB_GROUP(run_wake_test)
  `MSK_TB_GROUP(run_reset_test)
  `MSK_TB_GROUP(run_pricing_test)
  `MSK_TB_GROUP(run_sampling_test)

  `undef MSK_TB_TEST
  `undef MSK_TB_GROUP

  // Refuse a test that no block knows
  initial begin
    wait (test_ready);
    if (!(test_name inside {"smoke", "random", "coef_swap", "latency", "budget_sum", "settle", "floor", "floor_kp0", "vreg_noack", "clk_late_ack", "reset_midseq", "cap_in_slew", "thermal_trip", "mixed_rail"})) begin
      wait (unclaimed == 8);
      report_error($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
