// Critical shutdown and a first read through a reset of the block alone

// Gated core, hot core and their codes
localparam int unsigned CRIT_WARM_GATED = 1;
localparam int unsigned CRIT_WARM_HOT = 2;
localparam logic [9:0] CRIT_WARM_LIMIT = 10'h258;
localparam logic [9:0] CRIT_WARM_CODE = 10'h280;
localparam int unsigned CRIT_WARM_REPORT = 64;

// Wake to reset, reset length and the reads after it
localparam int unsigned CRIT_WARM_GAP = 200;
localparam int unsigned CRIT_WARM_CYCLES = 6;
localparam int unsigned CRIT_WARM_READ_GAP = 4096;

// Cold case: cycles the gated core is watched before a new wake
localparam int unsigned CRIT_COLD_WATCH = 2000;

// Hot core reports
bit crit_warm_reporting = 1'b0;
longint unsigned crit_warm_reports = 0;

// Per-cycle watch of the gated core, by kind: shutdown, switch, clock and CORE_IDLE
localparam int unsigned CRIT_WARM_KINDS = 4;
localparam int unsigned CRIT_WARM_SHOWN = 3;
bit crit_warm_watch = 1'b0;
bit crit_warm_expect_high = 1'b1;
int unsigned crit_warm_errors = 0;
int unsigned crit_warm_kind_errors[CRIT_WARM_KINDS];
longint unsigned crit_warm_kind_first[CRIT_WARM_KINDS];
longint unsigned crit_warm_checked = 0;
longint unsigned crit_warm_checked_reset = 0;

// Report one kind's first few differences, and count the rest
function automatic void crit_warm_error(int unsigned kind, string text);
  crit_warm_errors++;
  crit_warm_kind_errors[kind]++;
  if (crit_warm_kind_errors[kind] == 1) crit_warm_kind_first[kind] = cycle;
  if (crit_warm_kind_errors[kind] <= CRIT_WARM_SHOWN) begin
    report_error($sformatf("cycle %0d%s: %s", cycle, rst_n ? "" : " in reset", text));
  end
endfunction

function automatic void crit_warm_clear();
  crit_warm_errors = 0;
  crit_warm_checked = 0;
  crit_warm_checked_reset = 0;
  foreach (crit_warm_kind_errors[k]) begin
    crit_warm_kind_errors[k] = 0;
    crit_warm_kind_first[k]  = 0;
  end
endfunction

// Print the count and first cycle of every kind, failing on any
function automatic void crit_warm_summary(string what);
  string names[CRIT_WARM_KINDS] = '{"crit_shutdown", "pwr_sw_on", "core_clk_en", "CORE_IDLE"};
  for (int k = 0; k < CRIT_WARM_KINDS; k++) begin
    if (crit_warm_kind_errors[k] == 0) continue;
    report_error($sformatf("%s: %s wrong in %0d checks, first in cycle %0d", what, names[k],
                           crit_warm_kind_errors[k], crit_warm_kind_first[k]));
  end
endfunction

// Report the hot code in one cycle of every CRIT_WARM_REPORT, and check the
// shutdown and the gated core in every cycle
// The sensor is set at the rising edge, because the plant reads it at the falling one.
always @(posedge clk) begin
  if (crit_warm_reporting) begin
    u_plant.held_code[CRIT_WARM_HOT] = CRIT_WARM_CODE;
    u_plant.held[CRIT_WARM_HOT] = (crit_warm_reports % CRIT_WARM_REPORT) == 0;
    crit_warm_reports++;
  end
  if (crit_warm_watch) begin
    if (crit_warm_expect_high && crit_shutdown !== 1'b1) begin
      crit_warm_error(0, $sformatf("crit_shutdown is %b, expected 1", crit_shutdown));
    end
    if (pwr_sw_on[CRIT_WARM_GATED] !== 1'b0) begin
      crit_warm_error(1, $sformatf("pwr_sw_on[%0d] is %b, expected 0", CRIT_WARM_GATED,
                                   pwr_sw_on[CRIT_WARM_GATED]));
    end
    if (core_clk_en[CRIT_WARM_GATED] !== 1'b0) begin
      crit_warm_error(2, $sformatf("core_clk_en[%0d] is %b, expected 0", CRIT_WARM_GATED,
                                   core_clk_en[CRIT_WARM_GATED]));
    end
    crit_warm_checked++;
    if (!rst_n) crit_warm_checked_reset++;
  end
end

// Read CORE_IDLE of the gated core, which must show it gated with no wake
task automatic check_gated_word(string what);
  logic [31:0] data;
  read_idle(CRIT_WARM_GATED, data);
  if (data[1:0] != IDLE_POWER_GATED || data[5] || data[4]) begin
    crit_warm_error(3, $sformatf("%s: CORE_IDLE[%0d] 0x%08h has state %0d powered %0d waking %0d, expected %0d 0 0",
                                 what, CRIT_WARM_GATED, data, data[1:0], data[4], data[5],
                                 IDLE_POWER_GATED));
  end
endtask

// Latch the shutdown with core g gated past its dwell and a wake held back
task automatic crit_warm_prepare(string what);
  longint unsigned start;
  longint unsigned when;
  $display("tb: cycle %0d case: %s", cycle, what);
  crit_warm_reporting = 1'b0;
  u_plant.held[CRIT_WARM_HOT] = 1'b0;
  set_equal_load(160);
  idle_bring_up();

  // Gate core g and let it sit past the 256-cycle count
  u_apb.write(REG_THERM_CRIT, 32'(CRIT_WARM_LIMIT));
  power_gate(one_core(CRIT_WARM_GATED));
  wait_cycles(300);
  if (crit_shutdown !== 1'b0) report_error($sformatf("%s: crit_shutdown high before the hot core reports", what));

  // Start the reports of the hot core and wait for the latch
  crit_warm_reports = 0;
  crit_warm_reporting = 1'b1;
  start = cycle;
  while (crit_shutdown !== 1'b1 && cycle - start < 8) @(negedge clk);
  if (crit_shutdown !== 1'b1) begin
    report_error($sformatf("%s: crit_shutdown did not rise after core %0d reported 0x%03h", what,
                           CRIT_WARM_HOT, CRIT_WARM_CODE));
  end
  $display("tb: cycle %0d crit_shutdown latched, core %0d in %s", cycle, CRIT_WARM_GATED,
           u_idle.state[CRIT_WARM_GATED].name());

  // One wake event a cycle later, held back by the shutdown
  @(negedge clk);
  crit_warm_clear();
  crit_warm_expect_high = 1'b1;
  crit_warm_watch = 1'b1;
  pulse_wake(one_core(CRIT_WARM_GATED), when);
  $display("tb: cycle %0d wake event of core %0d", when, CRIT_WARM_GATED);
  wait_cycles(CRIT_WARM_GAP - 1);
  check_gated_word({what, ", before the reset"});
endtask

// Reset of the block alone: the shutdown and the held wake stay
task automatic crit_warm_case();
  longint unsigned release_cycle;
  longint unsigned watch_end;
  string what;
  what = "reset of the block alone with the shutdown latched";
  crit_warm_prepare(what);

  warm_reset(CRIT_WARM_CYCLES, what);
  release_cycle = cycle;
  after_warm_reset();

  // Software writes the limit and the ramp settings from the first cycle after reset
  $display("tb: cycle %0d THERM_CRIT write set up", cycle);
  u_apb.write(REG_THERM_CRIT, 32'(CRIT_WARM_LIMIT));
  program_ramp(8, 0, 32'h7FF_FFFF, 32'hFF_FFFF, 0);
  u_apb.write(REG_RAMP_AGE, 32'(RAMP_AGE_RESET));
  u_idle.grant_limit = hold_left() + ramp_request_bound(RAMP_AGE_RESET);
  check_gated_word({what, ", after the writes"});

  // Watch past the end of the slot hold and past any grant a wake could get
  watch_end = warm_slots_free + ramp_request_bound(RAMP_AGE_RESET) + 1000;
  $display("tb: cycle %0d slots free from cycle %0d, watching to cycle %0d", cycle,
           warm_slots_free, watch_end);
  while (cycle < watch_end) begin
    wait_cycles(CRIT_WARM_READ_GAP);
    check_gated_word($sformatf("%s, %0d cycles after it", what, cycle - release_cycle));
  end
  crit_warm_watch = 1'b0;
  $display("tb: cycle %0d %0d cycles checked, %0d in reset, %0d differences, %0d hot reports",
           cycle, crit_warm_checked, crit_warm_checked_reset, crit_warm_errors,
           crit_warm_reports / CRIT_WARM_REPORT);
  crit_warm_summary(what);
  if (crit_warm_checked_reset != CRIT_WARM_CYCLES) begin
    report_error($sformatf("%s: %0d reset cycles checked, expected %0d", what,
                           crit_warm_checked_reset, CRIT_WARM_CYCLES));
  end
  if (crit_warm_checked < watch_end - release_cycle) report_error({what, ": watch cut short"});
endtask

// Power-on reset: the shutdown clears, core g stays gated and forgets its wake
task automatic crit_cold_case();
  longint unsigned release_cycle;
  longint unsigned start;
  string what;
  what = "power-on reset with the shutdown latched";
  crit_warm_prepare(what);

  // Outputs follow pwr_good in every reset cycle, and the latch clears
  // The first reset cycle is left out of the shutdown check, because only the
  // cycles after it are sure to come after the clearing edge.
  $display("tb: cycle %0d power-on reset for %0d cycles", cycle, CRIT_WARM_CYCLES);
  crit_warm_watch = 1'b0;
  warm_rst = 1'b0;
  rst_n = 1'b0;
  for (int k = 0; k < CRIT_WARM_CYCLES; k++) begin
    #1;
    if (k > 0 && crit_shutdown !== 1'b0) begin
      report_error($sformatf("%s: crit_shutdown %b in reset cycle %0d", what, crit_shutdown, k + 1));
    end
    if (pwr_good[CRIT_WARM_GATED] !== 1'b0 || pwr_sw_on[CRIT_WARM_GATED] !== 1'b0 ||
        core_clk_en[CRIT_WARM_GATED] !== 1'b0 || core_iso[CRIT_WARM_GATED] !== 1'b1) begin
      report_error($sformatf("%s: core %0d in reset cycle %0d has pwr_good %b switch %b clock %b iso %b",
                             what, CRIT_WARM_GATED, k + 1, pwr_good[CRIT_WARM_GATED],
                             pwr_sw_on[CRIT_WARM_GATED], core_clk_en[CRIT_WARM_GATED],
                             core_iso[CRIT_WARM_GATED]));
    end
    @(negedge clk);
  end
  rst_n = 1'b1;
  release_cycle = cycle;
  $display("tb: reset released at cycle %0d", cycle);
  ramp_reset_values();
  u_idle.init_done = 1'b0;

  // POWER_GATED from the first cycle after reset, with no wake remembered
  check_gated_word({what, ", first cycle after it"});
  open_ramp_after_reset();
  u_idle.grant_limit = ramp_bound();
  crit_warm_expect_high = 1'b0;
  crit_warm_watch = 1'b1;
  start = cycle;
  while (cycle - start < CRIT_COLD_WATCH) begin
    if (crit_shutdown !== 1'b0) begin
      crit_warm_error(0, $sformatf("crit_shutdown is %b after a power-on reset with the limit at 0x3FF",
                                   crit_shutdown));
    end
    @(negedge clk);
  end
  crit_warm_watch = 1'b0;
  check_gated_word({what, ", no wake remembered"});
  crit_warm_summary(what);
  $display("tb: cycle %0d core %0d stayed gated for %0d cycles after the reset, %0d differences",
           cycle, CRIT_WARM_GATED, cycle - release_cycle, crit_warm_errors);

  // A new wake now powers the core through a ramp grant
  wake_and_count(one_core(CRIT_WARM_GATED), 1'b1, {what, ", new wake"});
  $display("tb: cycle %0d core %0d woke after the power-on reset", cycle, CRIT_WARM_GATED);

  // The written limit latches the shutdown again at the next report
  u_apb.write(REG_THERM_CRIT, 32'(CRIT_WARM_LIMIT));
  start = cycle;
  while (crit_shutdown !== 1'b1 && cycle - start < CRIT_WARM_REPORT + 8) @(negedge clk);
  if (crit_shutdown !== 1'b1) report_error({what, ": no shutdown after the limit was written again"});
  crit_warm_reporting = 1'b0;
  u_plant.held[CRIT_WARM_HOT] = 1'b0;
endtask

task automatic test_crit_warm_reset();
  crit_warm_case();
  crit_cold_case();
  check_transitions("crit_warm_reset");
endtask

// Telemetry read limit of the interface chapter
localparam int unsigned TEL_READ_WAITS = 5;

// Result of the read that the master runs beside the reset
logic [31:0] first_read_data;
logic first_read_error;
bit first_read_completed;
bit first_read_done;

// Read of TEL_PKG_ENERGY_LO set up in the last reset cycle, access from the first cycle after it
task automatic test_reset_first_read();
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned ACCESS_LIMIT = 16;
  logic [31:0] energy_before;
  int unsigned waits;
  bit ready_seen;
  logic [31:0] ready_data;
  logic ready_error;

  set_equal_load(160);
  bring_up(6.0 * NUM_CORES);
  wait_periods(2);

  // A snapshot before the reset, so that the 0 after it means something
  u_apb.write(REG_TEL_CTRL, 32'h1);
  u_apb.read(REG_TEL_PKG_ENERGY, energy_before);
  $display("tb: cycle %0d TEL_PKG_ENERGY_LO 0x%08h before the reset", cycle, energy_before);
  if (energy_before == 32'h0) report_error("package energy snapshot is 0 before the reset");

  // Set up the read in the last reset cycle
  first_read_done = 1'b0;
  fork
    begin
      wait_cycles(RESET_CYCLES - 1);
      $display("tb: cycle %0d setup of the read in the last reset cycle", cycle);
      u_apb.transfer(1'b0, REG_TEL_PKG_ENERGY, '0, '0, u_apb.default_prot, first_read_data,
                     first_read_error, first_read_completed);
      first_read_done = 1'b1;
    end
  join_none
  warm_reset(RESET_CYCLES, "first read");
  after_warm_reset();

  // Cycle 0 after reset is the setup phase, and each later cycle without pready is a wait
  waits = 0;
  ready_seen = 1'b0;
  for (int k = 0; k < ACCESS_LIMIT && !ready_seen; k++) begin
    #1;
    if (!(psel && penable && !pwrite && paddr == REG_TEL_PKG_ENERGY)) begin
      report_error($sformatf("cycle %0d after reset: the access phase is not on the bus", k));
    end
    if (pready) begin
      ready_seen = 1'b1;
      ready_data = prdata;
      ready_error = pslverr;
      if (k == 0) report_error("pready in the first cycle after reset, which is the setup phase");
      $display("tb: cycle %0d pready in cycle %0d after reset, %0d wait states", cycle, k, waits);
    end else if (k > 0) begin
      waits++;
    end
    @(negedge clk);
  end
  wait (first_read_done);
  if (!ready_seen) report_error($sformatf("no pready in %0d cycles after reset", ACCESS_LIMIT));
  if (waits > TEL_READ_WAITS) begin
    report_error($sformatf("%0d wait states, at most %0d allowed", waits, TEL_READ_WAITS));
  end
  if (!first_read_completed) report_error("the master saw the read dropped");
  if (ready_error !== 1'b0 || first_read_error !== 1'b0) report_error("PSLVERR on the read after reset");
  if (ready_data !== 32'h0 || first_read_data !== 32'h0) begin
    report_error($sformatf("TEL_PKG_ENERGY_LO after reset reads 0x%08h, expected 0", ready_data));
  end

  // A read of a later cycle still completes normally
  u_apb.read_check(REG_TEL_PKG_ENERGY, 32'h0, '1, "TEL_PKG_ENERGY_LO after reset, no snapshot");
endtask
