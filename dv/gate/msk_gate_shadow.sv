// Gate-level shadow of the small build

module msk_gate_shadow
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 16,
    parameter int unsigned NUM_RAILS  = 2,
    parameter int unsigned NUM_EVENTS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [2:0] pprot,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [NUM_CORES*NUM_EVENTS*ACT_W-1:0] core_activity,
    input logic [NUM_CORES*DROOP_W-1:0] droop_code,
    input logic [NUM_CORES*TEMP_W-1:0] temp_code,
    input logic [NUM_CORES-1:0] temp_valid,
    input logic [NUM_CORES-1:0] clk_stretch,
    input logic [NUM_CORES-1:0] issue_throttle,
    input logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code,
    input logic [NUM_CORES-1:0] clkgen_req,
    input logic [NUM_CORES-1:0] clkgen_ack,
    input logic [NUM_CORES-1:0] idle_req,
    input logic [NUM_CORES-1:0] wake_event,
    input logic [NUM_CORES-1:0] core_clk_en,
    input logic [NUM_CORES-1:0] core_iso,
    input logic [NUM_CORES-1:0] ret_save,
    input logic [NUM_CORES-1:0] ret_save_ack,
    input logic [NUM_CORES-1:0] ret_restore,
    input logic [NUM_CORES-1:0] ret_restore_ack,
    input logic [NUM_CORES-1:0] pwr_sw_on,
    input logic [NUM_CORES-1:0] pwr_good,
    input logic [NUM_RAILS*VCODE_W-1:0] vreg_code,
    input logic [NUM_RAILS-1:0] vreg_req,
    input logic [NUM_RAILS-1:0] vreg_ack,
    input logic ext_hot_async,
    input logic crit_shutdown
);

  localparam int unsigned MAX_W = 4096;

  // Netlist outputs
  logic [APB_DATA_W-1:0] gate_prdata;
  logic gate_pready;
  logic gate_pslverr;
  logic gate_irq;
  logic [NUM_CORES-1:0] gate_clk_stretch;
  logic [NUM_CORES-1:0] gate_issue_throttle;
  logic [NUM_CORES*CLK_CODE_W-1:0] gate_clkgen_code;
  logic [NUM_CORES-1:0] gate_clkgen_req;
  logic [NUM_CORES-1:0] gate_core_clk_en;
  logic [NUM_CORES-1:0] gate_core_iso;
  logic [NUM_CORES-1:0] gate_ret_save;
  logic [NUM_CORES-1:0] gate_ret_restore;
  logic [NUM_CORES-1:0] gate_pwr_sw_on;
  logic [NUM_RAILS*VCODE_W-1:0] gate_vreg_code;
  logic [NUM_RAILS-1:0] gate_vreg_req;
  logic gate_crit_shutdown;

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
      .prdata(gate_prdata),
      .pready(gate_pready),
      .pslverr(gate_pslverr),
      .irq(gate_irq),
      .core_activity(core_activity),
      .droop_code(droop_code),
      .temp_code(temp_code),
      .temp_valid(temp_valid),
      .clk_stretch(gate_clk_stretch),
      .issue_throttle(gate_issue_throttle),
      .clkgen_code(gate_clkgen_code),
      .clkgen_req(gate_clkgen_req),
      .clkgen_ack(clkgen_ack),
      .idle_req(idle_req),
      .wake_event(wake_event),
      .core_clk_en(gate_core_clk_en),
      .core_iso(gate_core_iso),
      .ret_save(gate_ret_save),
      .ret_save_ack(ret_save_ack),
      .ret_restore(gate_ret_restore),
      .ret_restore_ack(ret_restore_ack),
      .pwr_sw_on(gate_pwr_sw_on),
      .pwr_good(pwr_good),
      .vreg_code(gate_vreg_code),
      .vreg_req(gate_vreg_req),
      .vreg_ack(vreg_ack),
      .ext_hot_async(ext_hot_async),
      .crit_shutdown(gate_crit_shutdown)
  );

  int unsigned compared;
  int unsigned mismatches;

  // Count the bits where the netlist differs from a known value of the RTL
  function automatic int unsigned differing(logic [MAX_W-1:0] rtl, logic [MAX_W-1:0] gates);
    int unsigned count = 0;
    for (int b = 0; b < MAX_W; b++) begin
      if (!$isunknown(rtl[b]) && gates[b] !== rtl[b]) count++;
    end
    return count;
  endfunction

  task automatic compare(string name, logic [MAX_W-1:0] rtl, logic [MAX_W-1:0] gates);
    int unsigned count = differing(rtl, gates);
    if (count != 0) begin
      mismatches++;
      if (mismatches <= 20) begin
        $error("gate: %s differs in %0d bits at %0t (RTL %0h, netlist %0h)", name, count, $time,
               rtl, gates);
      end
    end
  endtask

  // Compare every output on the falling edge, from the first cycle out of reset
  initial begin
    compared = 0;
    mismatches = 0;
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      compared++;
      compare("prdata", MAX_W'(prdata), MAX_W'(gate_prdata));
      compare("pready", MAX_W'(pready), MAX_W'(gate_pready));
      compare("pslverr", MAX_W'(pslverr), MAX_W'(gate_pslverr));
      compare("irq", MAX_W'(irq), MAX_W'(gate_irq));
      compare("clk_stretch", MAX_W'(clk_stretch), MAX_W'(gate_clk_stretch));
      compare("issue_throttle", MAX_W'(issue_throttle), MAX_W'(gate_issue_throttle));
      compare("clkgen_code", MAX_W'(clkgen_code), MAX_W'(gate_clkgen_code));
      compare("clkgen_req", MAX_W'(clkgen_req), MAX_W'(gate_clkgen_req));
      compare("core_clk_en", MAX_W'(core_clk_en), MAX_W'(gate_core_clk_en));
      compare("core_iso", MAX_W'(core_iso), MAX_W'(gate_core_iso));
      compare("ret_save", MAX_W'(ret_save), MAX_W'(gate_ret_save));
      compare("ret_restore", MAX_W'(ret_restore), MAX_W'(gate_ret_restore));
      compare("pwr_sw_on", MAX_W'(pwr_sw_on), MAX_W'(gate_pwr_sw_on));
      compare("vreg_code", MAX_W'(vreg_code), MAX_W'(gate_vreg_code));
      compare("vreg_req", MAX_W'(vreg_req), MAX_W'(gate_vreg_req));
      compare("crit_shutdown", MAX_W'(crit_shutdown), MAX_W'(gate_crit_shutdown));
    end
  end

  final begin
    if (compared == 0) $error("gate: no cycle out of reset was compared");
    $display("gate: %0d cycles compared, %0d output mismatches", compared, mismatches);
  end
endmodule

bind msk_pmu msk_gate_shadow #(
    .NUM_CORES(NUM_CORES),
    .NUM_RAILS(NUM_RAILS),
    .NUM_EVENTS(NUM_EVENTS)
) u_gate_shadow (.*);
