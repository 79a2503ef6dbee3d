// Idle core testbench

module msk_idle_core_tb
  import msk_pkg::*;
;

  localparam logic [3:0] UNUSED_CODE = 4'd15;
  localparam logic [3:0] FAULT_ENTRY_CODE = 4'd13;
  localparam logic [3:0] CLOCK_GATED_CODE = 4'd1;
  localparam logic [3:0] POWER_GATED_CODE = 4'd6;
  localparam logic [3:0] RAMP_POWER_CODE = 4'd7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic warm_rst = 1'b0;
  logic idle_req = 1'b0;
  logic wake_event = 1'b0;
  logic fault_clr = 1'b0;
  logic pwr_good = 1'b1;
  logic switch_seen = 1'b0;
  logic core_clk_en;
  logic core_iso;
  logic ret_save;
  logic ret_restore;
  logic pwr_sw_on;
  logic ramp_req;
  level_t ramp_level;
  idle_state_e state;
  logic powered;
  logic waking;
  level_t cap;
  logic fault;
  int errors = 0;
  string test_name;

  msk_idle_core u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .idle_req(idle_req),
      .wake_event(wake_event),
      .ret_save_ack(1'b0),
      .ret_restore_ack(1'b0),
      .pwr_good(pwr_good),
      .core_clk_en(core_clk_en),
      .core_iso(core_iso),
      .ret_save(ret_save),
      .ret_restore(ret_restore),
      .pwr_sw_on(pwr_sw_on),
      .timeout_limit(timer_t'(99)),
      .wake_level(level_t'(4)),
      .fault_clr(fault_clr),
      .ceiling(level_t'(4)),
      .clock_fault(1'b0),
      .sequencer_ready(1'b1),
      .critical(1'b0),
      .window_close(1'b0),
      .window_done(1'b0),
      .ramp_req(ramp_req),
      .ramp_level(ramp_level),
      .ramp_grant(1'b0),
      .state(state),
      .powered(powered),
      .waking(waking),
      .cap(cap),
      .fault(fault)
  );

  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $display("[%0t] ERROR %s", $time, message);
  endtask

  // An unused state code parks the core in FAULT_ENTRY with the fault raised
  task automatic test_bad_state();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    #1;
    if (fault || !core_clk_en || core_iso) fail("core not active and clean after reset");

    $display("[%0t] state register set to the unused code %0d", $time, UNUSED_CODE);
    force u_dut.state_q = type(u_dut.state_q)'(UNUSED_CODE);
    @(posedge clk);
    #1;
    release u_dut.state_q;
    @(posedge clk);
    #1;
    if (u_dut.state_q != FAULT_ENTRY_CODE)
      fail($sformatf("state %0d after the unused code, expected FAULT_ENTRY", u_dut.state_q));
    if (!fault) fail("no idle fault after the unused code");
    if (!core_iso || core_clk_en || !pwr_sw_on) fail("core not parked powered, isolated and gated");

    repeat (20) @(posedge clk);
    #1;
    if (!fault || (u_dut.state_q != FAULT_ENTRY_CODE)) fail("fault or parked state not held");

    $display("[%0t] fault cleared", $time);
    fault_clr <= 1'b1;
    @(posedge clk);
    fault_clr <= 1'b0;
    @(posedge clk);
    #1;
    if (fault) fail("idle fault not cleared");
    if (u_dut.state_q != CLOCK_GATED_CODE)
      fail($sformatf("state %0d after the clear, expected CLOCK_GATED", u_dut.state_q));

    // Gated core, switch flop off
    power_on_reset(1'b0);
    if (pwr_sw_on || !core_iso || u_dut.state_q != POWER_GATED_CODE)
      fail("core not power gated after a reset with power good low");
    upset_gated("switch off", 1'b0);

    // Switch flop on with power good low
    power_on_reset(1'b1);
    pwr_good <= 1'b0;
    @(posedge clk);
    #1;
    if (!pwr_sw_on) fail("switch opened by a loss of power good");
    upset_gated("power good low", 1'b0);

    // Unused code held through a reset of the block alone
    power_on_reset(1'b0);
    $display("[%0t] unused code during a reset of the block alone", $time);
    force u_dut.state_q = type(u_dut.state_q)'(UNUSED_CODE);
    rst_n <= 1'b0;
    warm_rst <= 1'b1;
    @(posedge clk);
    #1;
    release u_dut.state_q;
    upset_gated("reset of the block alone", 1'b1);
  endtask

  // Watch the switch in every cycle of a gated case
  always @(posedge clk) if (pwr_sw_on) switch_seen <= 1'b1;

  task automatic power_on_reset(logic power);
    rst_n <= 1'b0;
    warm_rst <= 1'b0;
    pwr_good <= power;
    fault_clr <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    #1;
    if (fault) fail("idle fault after a power-on reset");
  endtask

  // Upset a gated core to the unused code; it must stay gated with the fault raised until a
  // clear, then wake only through a ramp request
  task automatic upset_gated(string what, bit in_reset);
    logic switch_was_on;
    $display("[%0t] %s: state register set to the unused code", $time, what);
    switch_was_on = pwr_sw_on;
    switch_seen = 1'b0;
    if (!in_reset) begin
      force u_dut.state_q = type(u_dut.state_q)'(UNUSED_CODE);
      @(posedge clk);
      #1;
      release u_dut.state_q;
    end else begin
      repeat (3) @(posedge clk);
      #1;
      if (u_dut.state_q != UNUSED_CODE) fail("unused code not kept by the reset of the block alone");
      rst_n <= 1'b1;
      warm_rst <= 1'b0;
      @(posedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    if (u_dut.state_q != POWER_GATED_CODE)
      fail($sformatf("%s: state %0d after the unused code, expected POWER_GATED", what,
                     u_dut.state_q));
    if (!fault) fail($sformatf("%s: no idle fault after the unused code", what));
    if (!core_iso || core_clk_en || ramp_req || pwr_sw_on)
      fail($sformatf("%s: core not isolated, gated and switched off", what));
    if (switch_was_on) switch_seen = 1'b0;

    $display("[%0t] %s: wake while faulted", $time, what);
    wake_event <= 1'b1;
    @(posedge clk);
    wake_event <= 1'b0;
    repeat (20) @(posedge clk);
    #1;
    if (!fault || (u_dut.state_q != POWER_GATED_CODE) || ramp_req)
      fail($sformatf("%s: faulted core left POWER_GATED", what));

    $display("[%0t] %s: fault cleared, then a wake", $time, what);
    fault_clr <= 1'b1;
    @(posedge clk);
    fault_clr <= 1'b0;
    pwr_good <= 1'b0;
    wake_event <= 1'b1;
    @(posedge clk);
    wake_event <= 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (fault) fail($sformatf("%s: idle fault not cleared", what));
    if ((u_dut.state_q != RAMP_POWER_CODE) || !ramp_req)
      fail($sformatf("%s: state %0d after the wake, expected RAMP_POWER with a ramp request", what,
                     u_dut.state_q));
    repeat (10) @(posedge clk);
    #1;
    if (switch_seen) fail($sformatf("%s: power switch closed without a ramp grant", what));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "bad_state";
    $display("[0] test %s", test_name);
    case (test_name)
      "bad_state": test_bad_state();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (2) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
