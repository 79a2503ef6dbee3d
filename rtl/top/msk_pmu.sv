// Mudskipper-PMU top level

module msk_pmu
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,

    // APB4 slave
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,

    // Core activity and sensors
    input logic [NUM_CORES*NUM_EVENTS*ACT_W-1:0] core_activity,
    input logic [NUM_CORES*DROOP_W-1:0] droop_code,
    input logic [NUM_CORES*TEMP_W-1:0] temp_code,
    input logic [NUM_CORES-1:0] temp_valid,

    // Droop response
    output logic [NUM_CORES-1:0] clk_stretch,
    output logic [NUM_CORES-1:0] issue_throttle,

    // Clock generators
    output logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code,
    output logic [NUM_CORES-1:0] clkgen_req,
    input logic [NUM_CORES-1:0] clkgen_ack,

    // Idle-state handshakes
    input  logic [NUM_CORES-1:0] idle_req,
    input  logic [NUM_CORES-1:0] wake_event,
    output logic [NUM_CORES-1:0] core_clk_en,
    output logic [NUM_CORES-1:0] core_iso,
    output logic [NUM_CORES-1:0] ret_save,
    input  logic [NUM_CORES-1:0] ret_save_ack,
    output logic [NUM_CORES-1:0] ret_restore,
    input  logic [NUM_CORES-1:0] ret_restore_ack,
    output logic [NUM_CORES-1:0] pwr_sw_on,
    input  logic [NUM_CORES-1:0] pwr_good,

    // Regulators
    output logic [NUM_RAILS*VCODE_W-1:0] vreg_code,
    output logic [NUM_RAILS-1:0] vreg_req,
    input logic [NUM_RAILS-1:0] vreg_ack,

    // Thermal
    input  logic ext_hot_async,
    output logic crit_shutdown
);

  logic unit_pready;
  logic [NUM_CORES-1:0] unit_clk_stretch;
  logic unit_crit_shutdown;
  logic [NUM_CORES-1:0] unit_issue_throttle;
  logic [NUM_RAILS-1:0] unit_vreg_req;
  logic [NUM_CORES-1:0] unit_clkgen_req;

  // Stop elaboration on sizes the units do not support
  // The rail model's schedule, the sequencer's maximum trees and the ramp
  // limiter's counts are built for eight cores on each of one to eight rails.
  if (NUM_CORES != 8 * NUM_RAILS || NUM_RAILS < 1 || NUM_RAILS > 8) begin : g_size_check
    $error("msk_pmu: %0d cores on %0d rails is not a supported size", NUM_CORES, NUM_RAILS);
  end

  // Unit interfaces
  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) cfg ();

  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();

  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est ();

  msk_budget_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) budget ();

  msk_target_if #(.NUM_CORES(NUM_CORES)) target ();

  msk_cap_if #(.NUM_CORES(NUM_CORES)) thermal_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) droop_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) idle_cap ();

  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate ();

  msk_ramp_if #(.NUM_CORES(NUM_CORES)) seq_ramp ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) idle_ramp ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) droop_ramp ();

  msk_rampstat_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) rampstat ();

  msk_railstate_if #(.NUM_RAILS(NUM_RAILS)) railstate ();

  msk_droop_if #(.NUM_CORES(NUM_CORES)) droop_if ();

  msk_telread_if telread ();

  msk_temp_if #(.NUM_CORES(NUM_CORES)) temperature ();

  msk_idle_if #(.NUM_CORES(NUM_CORES)) idle ();

  // Register block
  msk_regblock #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_regblock (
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
      .pready(unit_pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg),
      .status(status),
      .est(est),
      .temp(temperature),
      .budget(budget),
      .target(target),
      .opstate(opstate),
      .rail(railstate),
      .droop(droop_if),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .idle(idle),
      .ramp(rampstat),
      .tel(telread)
  );

  // Power estimator
  msk_power_estimator #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_estimator (
      .clk(clk),
      .rst_n(rst_n),
      .activity(core_activity),
      .core_clk_en(core_clk_en),
      .cfg(cfg),
      .opstate(opstate),
      .temp(temperature),
      .idle(idle),
      .est(est)
  );

  // Thermal manager
  msk_thermal #(
      .NUM_CORES(NUM_CORES)
  ) u_thermal (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .temp_code(temp_code),
      .temp_valid(temp_valid),
      .ext_hot_async(ext_hot_async),
      .crit_shutdown(unit_crit_shutdown),
      .cfg(cfg),
      .temp(temperature),
      .cap(thermal_cap),
      .status(status)
  );

  // Capping loop
  msk_capping_loop #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_capping (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .est(est),
      .temp(temperature),
      .budget(budget),
      .rail(railstate),
      .status(status)
  );

  // Budget allocator
  msk_budget_allocator #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_allocator (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .est(est),
      .temp(temperature),
      .budget(budget),
      .opstate(opstate),
      .thermal_cap(thermal_cap),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .idle(idle),
      .target(target),
      .status(status)
  );

  // Operating-point sequencer
  msk_opp_sequencer #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .target(target),
      .thermal_cap(thermal_cap),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .droop_hold(droop_if.hold),
      .ramp(seq_ramp),
      .opstate(opstate),
      .status(status),
      .vreg_code(vreg_code),
      .vreg_req(unit_vreg_req),
      .vreg_ack(vreg_ack),
      .clkgen_code(clkgen_code),
      .clkgen_req(unit_clkgen_req),
      .clkgen_ack(clkgen_ack)
  );

  // Rail model
  msk_rail_model #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_rail_model (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .est(est),
      .opstate(opstate),
      .rail(railstate),
      .status(status)
  );

  // Droop response
  msk_droop_response #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_droop (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .droop_code(droop_code),
      .clk_stretch(unit_clk_stretch),
      .issue_throttle(unit_issue_throttle),
      .cfg(cfg),
      .opstate(opstate),
      .cap(droop_cap),
      .droop(droop_if),
      .ramp(droop_ramp),
      .status(status)
  );

  // Ramp limiter
  msk_ramp_limiter #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_ramp (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .cfg(cfg),
      .seq_ramp(seq_ramp),
      .idle_ramp(idle_ramp),
      .droop_ramp(droop_ramp),
      .stat(rampstat)
  );

  // Idle states
  msk_idle_states #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_idle (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .idle_req(idle_req),
      .wake_event(wake_event),
      .ret_save_ack(ret_save_ack),
      .ret_restore_ack(ret_restore_ack),
      .pwr_good(pwr_good),
      .core_clk_en(core_clk_en),
      .core_iso(core_iso),
      .ret_save(ret_save),
      .ret_restore(ret_restore),
      .pwr_sw_on(pwr_sw_on),
      .cfg(cfg),
      .opstate(opstate),
      .temp(temperature),
      .est(est),
      .idle(idle),
      .cap(idle_cap),
      .ramp(idle_ramp),
      .status(status)
  );

  // Telemetry
  msk_telemetry #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_telemetry (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .est(est),
      .idle(idle),
      .target(target),
      .temp(temperature),
      .droop(droop_if),
      .ramp(rampstat),
      .read(telread)
  );

  // Force ready, requests and stretch low in the cycles that reset is sampled low
  // The flops only clear at the first reset edge, and a transfer must not
  // complete at that edge.
  assign pready = unit_pready & rst_n;
  assign vreg_req = unit_vreg_req & {NUM_RAILS{rst_n}};
  assign clkgen_req = unit_clkgen_req & {NUM_CORES{rst_n}};
  assign clk_stretch = unit_clk_stretch & {NUM_CORES{rst_n}};

  // Keep throttle and the critical shutdown through a reset of the block alone
  assign issue_throttle = unit_issue_throttle & {NUM_CORES{rst_n | warm_rst}};
  assign crit_shutdown = unit_crit_shutdown & (rst_n | warm_rst);

endmodule
