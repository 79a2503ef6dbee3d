// Reset from unknown values, small-build netlist

module msk_gate_xcheck_tb;
  import msk_pkg::*;

  localparam int unsigned NUM_CORES = 16;
  localparam int unsigned NUM_RAILS = 2;
  localparam int unsigned NUM_EVENTS = 8;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;
  logic warm_rst;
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
  logic [NUM_CORES*NUM_EVENTS*ACT_W-1:0] core_activity;
  logic [NUM_CORES*DROOP_W-1:0] droop_code;
  logic [NUM_CORES*TEMP_W-1:0] temp_code;
  logic [NUM_CORES-1:0] temp_valid;
  logic [NUM_CORES-1:0] clk_stretch;
  logic [NUM_CORES-1:0] issue_throttle;
  logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code;
  logic [NUM_CORES-1:0] clkgen_req;
  logic [NUM_CORES-1:0] clkgen_ack;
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
  logic [NUM_RAILS*VCODE_W-1:0] vreg_code;
  logic [NUM_RAILS-1:0] vreg_req;
  logic [NUM_RAILS-1:0] vreg_ack;
  logic ext_hot_async;
  logic crit_shutdown;

  msk_pmu_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .core_activity(core_activity),
      .droop_code(droop_code),
      .temp_code(temp_code),
      .temp_valid(temp_valid),
      .clk_stretch(clk_stretch),
      .issue_throttle(issue_throttle),
      .clkgen_code(clkgen_code),
      .clkgen_req(clkgen_req),
      .clkgen_ack(clkgen_ack),
      .idle_req(idle_req),
      .wake_event(wake_event),
      .core_clk_en(core_clk_en),
      .core_iso(core_iso),
      .ret_save(ret_save),
      .ret_save_ack(ret_save_ack),
      .ret_restore(ret_restore),
      .ret_restore_ack(ret_restore_ack),
      .pwr_sw_on(pwr_sw_on),
      .pwr_good(pwr_good),
      .vreg_code(vreg_code),
      .vreg_req(vreg_req),
      .vreg_ack(vreg_ack),
      .ext_hot_async(ext_hot_async),
      .crit_shutdown(crit_shutdown)
  );

  int unsigned unknown_cycles;
  int unsigned checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report every output that is still unknown, and fail on the control ones
  task automatic check_outputs(int unsigned cycle);
    int unsigned unknown = 0;
    if ($isunknown(prdata)) begin
      unknown++;
      $error("xcheck: control output prdata unknown (cycle %0d): %b", cycle, prdata);
    end
    if ($isunknown(pready)) begin
      unknown++;
      $error("xcheck: control output pready unknown (cycle %0d): %b", cycle, pready);
    end
    if ($isunknown(pslverr)) begin
      unknown++;
      $error("xcheck: control output pslverr unknown (cycle %0d): %b", cycle, pslverr);
    end
    if ($isunknown(irq)) begin
      unknown++;
      $error("xcheck: control output irq unknown (cycle %0d): %b", cycle, irq);
    end
    if ($isunknown(clk_stretch)) begin
      unknown++;
      $error("xcheck: control output clk_stretch unknown (cycle %0d): %b", cycle, clk_stretch);
    end
    if ($isunknown(issue_throttle)) begin
      unknown++;
      $error("xcheck: control output issue_throttle unknown (cycle %0d): %b", cycle, issue_throttle);
    end
    if ($isunknown(clkgen_code)) $display("xcheck: data output clkgen_code unknown (cycle %0d)", cycle);
    if ($isunknown(clkgen_req)) begin
      unknown++;
      $error("xcheck: control output clkgen_req unknown (cycle %0d): %b", cycle, clkgen_req);
    end
    if ($isunknown(core_clk_en)) begin
      unknown++;
      $error("xcheck: control output core_clk_en unknown (cycle %0d): %b", cycle, core_clk_en);
    end
    if ($isunknown(core_iso)) begin
      unknown++;
      $error("xcheck: control output core_iso unknown (cycle %0d): %b", cycle, core_iso);
    end
    if ($isunknown(ret_save)) begin
      unknown++;
      $error("xcheck: control output ret_save unknown (cycle %0d): %b", cycle, ret_save);
    end
    if ($isunknown(ret_restore)) begin
      unknown++;
      $error("xcheck: control output ret_restore unknown (cycle %0d): %b", cycle, ret_restore);
    end
    if ($isunknown(pwr_sw_on)) begin
      unknown++;
      $error("xcheck: control output pwr_sw_on unknown (cycle %0d): %b", cycle, pwr_sw_on);
    end
    if ($isunknown(vreg_code)) $display("xcheck: data output vreg_code unknown (cycle %0d)", cycle);
    if ($isunknown(vreg_req)) begin
      unknown++;
      $error("xcheck: control output vreg_req unknown (cycle %0d): %b", cycle, vreg_req);
    end
    if ($isunknown(crit_shutdown)) begin
      unknown++;
      $error("xcheck: control output crit_shutdown unknown (cycle %0d): %b", cycle, crit_shutdown);
    end
    if (unknown != 0) unknown_cycles++;
    checked++;
  endtask

  // Hold every input at 0 and reset the netlist from unknown values
  initial begin
    rst_n = '0;
    warm_rst = '0;
    paddr = '0;
    psel = '0;
    penable = '0;
    pwrite = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    core_activity = '0;
    droop_code = '0;
    temp_code = '0;
    temp_valid = '0;
    clkgen_ack = '0;
    idle_req = '0;
    wake_event = '0;
    ret_save_ack = '0;
    ret_restore_ack = '0;
    pwr_good = '0;
    vreg_ack = '0;
    ext_hot_async = '0;
    unknown_cycles = 0;
    checked = 0;

    // Make sure that the netlist starts unknown, or the check could not fail.
    // The outputs are gated by rst_n, so the reset is lifted for this look.
    rst_n = 1'b1;
    #1;
    if (!$isunknown({vreg_req, clkgen_req, pwr_sw_on, core_iso, core_clk_en, irq})) begin
      $error("xcheck: the control outputs are known before any clock edge");
    end
    $display("xcheck: control outputs unknown at the start, as expected");
    rst_n = 1'b0;
    $display("xcheck: reset held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("xcheck: reset released, checking %0d cycles", CHECK_CYCLES);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs(cycle);
    end
    if (checked != CHECK_CYCLES) $error("xcheck: %0d of %0d cycles checked", checked, CHECK_CYCLES);
    if (unknown_cycles == 0) begin
      $display("xcheck: PASSED, every control output known for %0d cycles after reset", checked);
    end else begin
      $display("xcheck: FAILED, control outputs unknown in %0d of %0d cycles", unknown_cycles, checked);
    end
    $finish;
  end
endmodule
