// Register block

module msk_regblock
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,

    // APB4
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,

    msk_cfg_if.regs cfg,
    msk_status_if.regs status,
    msk_est_if.consumer est,
    msk_temp_if.consumer temp,
    msk_budget_if.monitor budget,
    msk_target_if.consumer target,
    msk_opstate_if.consumer opstate,
    msk_railstate_if.consumer rail,
    msk_droop_if.consumer droop,
    msk_cap_if.consumer droop_cap,
    msk_cap_if.consumer idle_cap,
    msk_idle_if.consumer idle,
    msk_rampstat_if.consumer ramp,
    msk_telread_if.regs tel
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;

  logic [WORD_W-1:0] lookup_word;
  logic [APB_DATA_W-1:0] lookup_wdata;
  logic [APB_DATA_W-1:0] lookup_mask;
  logic lookup_hit;
  logic lookup_writable;
  logic lookup_refused;
  logic lookup_loop_refused;
  logic lookup_slow;
  logic [APB_DATA_W-1:0] lookup_rdata;

  logic write_valid;
  logic [WORD_W-1:0] write_word;
  logic [APB_DATA_W-1:0] write_data;
  logic [APB_DATA_W-1:0] write_mask;
  logic loop_refused;

  logic obs_start;
  logic [WORD_W-1:0] obs_word;
  logic obs_valid;
  logic [APB_DATA_W-1:0] obs_rdata;

  logic config_hit;
  logic config_readonly;
  logic [APB_DATA_W-1:0] config_rdata;
  logic tables_hit;
  logic [APB_DATA_W-1:0] tables_rdata;
  logic status_hit;
  logic status_writable;
  logic [APB_DATA_W-1:0] status_rdata;
  logic obs_hit;
  logic units_hit;
  logic [APB_DATA_W-1:0] units_rdata;
  logic unit_obs_hit;
  logic base_obs_valid;
  logic [APB_DATA_W-1:0] base_obs_rdata;
  logic unit_obs_valid;
  logic [APB_DATA_W-1:0] unit_obs_rdata;
  logic tel_hit;
  logic tel_valid;
  logic [APB_DATA_W-1:0] tel_rdata;

  // APB slave
  msk_regs_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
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
      .lookup_word(lookup_word),
      .lookup_wdata(lookup_wdata),
      .lookup_mask(lookup_mask),
      .lookup_hit(lookup_hit),
      .lookup_writable(lookup_writable),
      .lookup_refused(lookup_refused),
      .lookup_loop_refused(lookup_loop_refused),
      .lookup_slow(lookup_slow),
      .lookup_rdata(lookup_rdata),
      .write_valid(write_valid),
      .write_word(write_word),
      .write_data(write_data),
      .write_mask(write_mask),
      .loop_refused(loop_refused),
      .obs_start(obs_start),
      .obs_word(obs_word),
      .obs_valid(obs_valid),
      .obs_rdata(obs_rdata)
  );

  // Combine the lookups, every address hits at most one block
  assign lookup_hit = config_hit || tables_hit || status_hit || units_hit || obs_hit ||
      unit_obs_hit || tel_hit;
  assign lookup_writable = (config_hit && !config_readonly) || tables_hit ||
      (status_hit && status_writable) || units_hit;
  assign lookup_slow = obs_hit || unit_obs_hit || tel_hit;
  assign lookup_rdata = config_rdata | tables_rdata | status_rdata | units_rdata;

  // Slow reads, only the source that was started answers
  assign obs_valid = base_obs_valid || unit_obs_valid || tel_valid;
  assign obs_rdata = base_obs_rdata | unit_obs_rdata | tel_rdata;

  // Configuration
  msk_regs_config #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_word(lookup_word),
      .lookup_wdata(lookup_wdata),
      .lookup_mask(lookup_mask),
      .lookup_hit(config_hit),
      .lookup_readonly(config_readonly),
      .lookup_refused(lookup_refused),
      .lookup_loop_refused(lookup_loop_refused),
      .lookup_rdata(config_rdata),
      .write_valid(write_valid),
      .write_word(write_word),
      .write_data(write_data),
      .write_mask(write_mask),
      .init_done(opstate.init_done),
      .cfg(cfg)
  );

  // Configuration of the rail model, droop, ramp, idle and telemetry units
  msk_regs_units #(
      .NUM_RAILS(NUM_RAILS)
  ) u_units (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_word(lookup_word),
      .lookup_hit(units_hit),
      .lookup_rdata(units_rdata),
      .write_valid(write_valid),
      .write_word(write_word),
      .write_data(write_data),
      .write_mask(write_mask),
      .apply_pending(rail.apply_pending),
      .cfg(cfg)
  );

  // Estimation tables
  msk_regs_tables #(
      .NUM_EVENTS(NUM_EVENTS)
  ) u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_word(lookup_word),
      .lookup_hit(tables_hit),
      .lookup_rdata(tables_rdata),
      .write_valid(write_valid),
      .write_word(write_word),
      .write_data(write_data),
      .write_mask(write_mask),
      .window_close(est.window_close),
      .cfg(cfg)
  );

  // Status and interrupts
  msk_regs_status #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .lookup_word(lookup_word),
      .lookup_hit(status_hit),
      .lookup_writable(status_writable),
      .lookup_rdata(status_rdata),
      .write_valid(write_valid),
      .write_word(write_word),
      .write_data(write_data),
      .write_mask(write_mask),
      .window_close(est.window_close),
      .loop_refused(loop_refused),
      .pkg_power(est.pkg_power),
      .critical(temp.critical),
      .status(status),
      .budget(budget),
      .irq(irq),
      .cfg(cfg)
  );

  // Observation
  msk_regs_obs #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_obs (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_word(lookup_word),
      .lookup_hit(obs_hit),
      .start(obs_start),
      .word(obs_word),
      .valid(base_obs_valid),
      .rdata(base_obs_rdata),
      .est(est),
      .temp(temp),
      .budget(budget),
      .target(target),
      .opstate(opstate)
  );

  // Observation of the droop, idle, rail model and ramp units
  msk_regs_obs_units #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_obs_units (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_word(lookup_word),
      .lookup_hit(unit_obs_hit),
      .start(obs_start),
      .word(obs_word),
      .valid(unit_obs_valid),
      .rdata(unit_obs_rdata),
      .idle_fault(status.idle_fault),
      .rail(rail),
      .droop(droop),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .idle(idle),
      .ramp(ramp)
  );

  // Telemetry counters
  msk_regs_telread #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_telread (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_word(lookup_word),
      .lookup_hit(tel_hit),
      .start(obs_start),
      .word(obs_word),
      .valid(tel_valid),
      .rdata(tel_rdata),
      .tel(tel)
  );

endmodule
