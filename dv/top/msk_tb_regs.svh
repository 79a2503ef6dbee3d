// Register map and programming steps

// Identification and control
localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_BUILD = 16'h0004;
localparam logic [15:0] REG_CTRL = 16'h0008;
localparam logic [15:0] REG_STATUS = 16'h000C;
localparam logic [15:0] REG_TABLE_CTRL = 16'h0010;
localparam logic [15:0] REG_WINDOW_COUNT = 16'h0014;
localparam logic [15:0] REG_PERIOD_COUNT = 16'h0018;
localparam logic [15:0] REG_PKG_POWER = 16'h001C;
localparam logic [15:0] REG_PKG_GRANT = 16'h0020;

// Interrupts and status
localparam logic [15:0] REG_IRQ_STATUS = 16'h0040;
localparam logic [15:0] REG_IRQ_ENABLE = 16'h0044;
localparam logic [15:0] REG_RAIL_FLOORED = 16'h0048;
localparam logic [15:0] REG_VREG_FAULT = 16'h004C;
localparam logic [15:0] REG_TRIP = 16'h0050;
localparam logic [15:0] REG_THERM_FLOORED = 16'h0058;
localparam logic [15:0] REG_CLK_TIMEOUT = 16'h0060;
localparam logic [15:0] REG_CLK_STRAY = 16'h0068;

// Thermal manager
localparam logic [15:0] REG_THERM_FILTER = 16'h0080;
localparam logic [15:0] REG_THERM_TRIP = 16'h0084;
localparam logic [15:0] REG_THERM_CRIT = 16'h0088;
localparam logic [15:0] REG_THERM_HOT = 16'h008C;

// Capping loop
localparam logic [15:0] REG_CAP_PKG_LIMIT = 16'h00A0;
localparam logic [15:0] REG_CAP_THERM_LIMIT = 16'h00A4;
localparam logic [15:0] REG_CAP_PKG_GAIN = 16'h00A8;
localparam logic [15:0] REG_CAP_RAIL_GAIN = 16'h00AC;
localparam logic [15:0] REG_CAP_THERM_GAIN = 16'h00B0;
localparam logic [15:0] REG_CAP_PKG_MAX = 16'h00B4;
localparam logic [15:0] REG_CAP_RAIL_MAX = 16'h00B8;
localparam logic [15:0] REG_CAP_CORE_MAX = 16'h00BC;
localparam logic [15:0] REG_CAP_RAIL_LIMIT = 16'h00C0;
localparam logic [15:0] REG_CAP_PKG_DELTA = 16'h01DC;
localparam logic [15:0] REG_CAP_RAIL_DELTA = 16'h01E0;

// Allocator and sequencer
localparam logic [15:0] REG_ALLOC_WAKE_ACTIVITY = 16'h00E0;
localparam logic [15:0] REG_ALLOC_MIN_ACTIVITY = 16'h00E4;
localparam logic [15:0] REG_SEQ_SLEW = 16'h0100;
localparam logic [15:0] REG_SEQ_SETTLE = 16'h0104;
localparam logic [15:0] REG_SEQ_VREG_TIMEOUT = 16'h0108;
localparam logic [15:0] REG_SEQ_CLK_TIMEOUT = 16'h010C;
localparam logic [15:0] REG_SEQ_SW_LIMIT = 16'h0140;
localparam logic [15:0] REG_OP_POINT = 16'h0180;

// Estimation tables, shadow bank
localparam logic [15:0] REG_EST_COEF = 16'h0200;
localparam logic [15:0] REG_EST_FREQ = 16'h0240;
localparam logic [15:0] REG_EST_RET_FRAC = 16'h0280;
localparam logic [15:0] REG_EST_LEAK = 16'h0300;

// Observation spaces
localparam logic [15:0] REG_CORE_BASE = 16'h4000;
localparam logic [15:0] REG_RAIL_BASE = 16'h5000;
localparam int unsigned OBS_STRIDE = 32'h20;
localparam int unsigned CORE_POWER = 32'h00;
localparam int unsigned CORE_CURRENT = 32'h04;
localparam int unsigned CORE_ACTIVITY = 32'h08;
localparam int unsigned CORE_LEAKAGE = 32'h0C;
localparam int unsigned CORE_TEMP = 32'h10;
localparam int unsigned CORE_LEVEL = 32'h14;
localparam int unsigned CORE_BUDGET = 32'h18;
localparam int unsigned CORE_THERM_BUDGET = 32'h1C;
localparam int unsigned RAIL_POWER = 32'h00;
localparam int unsigned RAIL_CURRENT = 32'h04;
localparam int unsigned RAIL_VAVG = 32'h08;
localparam int unsigned RAIL_SCALE = 32'h0C;
localparam int unsigned RAIL_VFORCE = 32'h10;
localparam int unsigned RAIL_VCODE = 32'h14;
localparam int unsigned RAIL_BUDGET = 32'h18;
localparam int unsigned RAIL_RECIP = 32'h1C;

// Field positions
localparam int unsigned CTRL_LOOP_EN = 0;
localparam int unsigned STATUS_LOOP_STARTED = 0;
localparam int unsigned STATUS_INIT_DONE = 1;
localparam int unsigned STATUS_OP_TABLE_OK = 2;
localparam int unsigned IRQ_PKG_FLOORED = 3;
localparam int unsigned IRQ_VREG_TIMEOUT = 6;
localparam int unsigned IRQ_CLK_TIMEOUT = 8;
localparam int unsigned IRQ_CLK_STRAY = 9;
localparam int unsigned IRQ_LOOP_REFUSED = 13;

// Address of a per-core or per-rail observation word
function automatic logic [15:0] core_reg(int unsigned core, int unsigned word);
  return REG_CORE_BASE + 16'(core * OBS_STRIDE + word);
endfunction

function automatic logic [15:0] rail_reg(int unsigned rail, int unsigned word);
  return REG_RAIL_BASE + 16'(rail * OBS_STRIDE + word);
endfunction

// Convert watts to the 2^-16 W budget format
function automatic logic [31:0] watts_code(real watts);
  real code;
  code = watts * 65536.0;
  if (code < 0.0) return 0;
  if (code > 1073741823.0) return 32'h3FFF_FFFF;
  return 32'(longint'(code));
endfunction

// Write the op-point table from the testbench levels
task automatic program_op_table();
  string line;
  for (int l = 0; l < NUM_LEVELS; l++) begin
    u_apb.write(REG_OP_POINT + 16'(4 * l), {16'h0, 8'(level_vmin(l)), 8'(level_clk_code(l))});
    op_vmin_written[l] = level_vmin(l);
  end
  vf_unsure_until = cycle + 8;
  if (logging) begin
    line = "optable";
    for (int l = 0; l < NUM_LEVELS; l++) line = {line, $sformatf(" %0d", level_vmin(l))};
    $fdisplay(log_fd, "%s", line);
  end
endtask

// Write one table bank into the shadow bank
task automatic program_bank(int unsigned tag);
  shadow_bank_tag = tag;
  for (int e = 0; e < event_count; e++) u_apb.write(REG_EST_COEF + 16'(4 * e), bank_coef[tag][e]);
  for (int l = 0; l < NUM_LEVELS; l++) begin
    u_apb.write(REG_EST_FREQ + 16'(4 * l), bank_freq[tag][l]);
  end
  u_apb.write(REG_EST_RET_FRAC, bank_ret[tag]);
  for (int i = 0; i < LEAK_ENTRIES; i++) u_apb.write(REG_EST_LEAK + 16'(4 * i), bank_leak[tag][i]);
endtask

// Request a bank swap, which the window tracker sees complete on the bus
task automatic request_swap();
  u_apb.write(REG_TABLE_CTRL, 32'h1);
endtask

// Load a bank and make it active at the next close
task automatic load_bank(int unsigned tag);
  logic [31:0] data;
  program_bank(tag);
  request_swap();
  wait_windows(1);
  u_apb.read(REG_TABLE_CTRL, data);
  if (data[8]) report_error("TABLE_CTRL: swap still pending after a window close");
endtask

// Program the sequencer, thermal manager and capping loop
task automatic program_defaults(real cap_watts, int unsigned kp = 16'h0040,
                                int unsigned ki = 16'h0020);
  u_apb.write(REG_SEQ_SLEW, slew_step);
  u_apb.write(REG_SEQ_SETTLE, SEQ_SETTLE);
  if (logging) $fdisplay(log_fd, "seqcfg slew %0d settle %0d", slew_step, SEQ_SETTLE);
  u_apb.write(REG_SEQ_VREG_TIMEOUT, SEQ_VREG_TIMEOUT);
  u_apb.write(REG_SEQ_CLK_TIMEOUT, SEQ_CLK_TIMEOUT);
  u_apb.write(REG_THERM_FILTER, 2);
  cfg_filt_shift = 2;
  u_apb.write(REG_CAP_PKG_GAIN, {16'(ki), 16'(kp)});
  u_apb.write(REG_CAP_RAIL_GAIN, {16'(ki), 16'(kp)});
  u_apb.write(REG_CAP_THERM_GAIN, {16'(ki), 16'(kp)});
  u_apb.write(REG_ALLOC_WAKE_ACTIVITY, 32'h0000_2000);
  u_apb.write(REG_ALLOC_MIN_ACTIVITY, 32'h0000_0010);
  open_ramp_after_reset();
  set_pkg_cap(cap_watts);
endtask

// Set the package cap
task automatic set_pkg_cap(real watts);
  u_apb.write(REG_CAP_PKG_LIMIT, watts_code(watts));
  pkg_cap_watts = watts;
  $display("tb: cycle %0d package cap %.2f W", cycle, watts);
endtask

// Enable the loop with the initial level
task automatic enable_loop();
  u_apb.write(REG_CTRL, 32'(init_level << 8) | 32'h1);
  $display("tb: cycle %0d loop enabled, initial level %0d", cycle, init_level);
endtask

// Wait for the sequencer initialization to finish
task automatic wait_init_done(longint unsigned limit);
  logic [31:0] data;
  longint unsigned start;
  start = cycle;
  do begin
    wait_cycles(64);
    u_apb.read(REG_STATUS, data);
  end while (!data[STATUS_INIT_DONE] && cycle - start < limit);
  if (!data[STATUS_INIT_DONE]) begin
    report_error($sformatf("STATUS.INIT_DONE still 0 after %0d cycles", cycle - start));
  end else begin
    $display("tb: cycle %0d sequencer initialization done", cycle);
  end
endtask

// Set software floor and ceiling of one core
task automatic set_core_limits(int unsigned core, int unsigned floor, int unsigned ceiling);
  logic [31:0] data;
  logic [15:0] addr;
  addr = REG_SEQ_SW_LIMIT + 16'(4 * (core / 4));
  data = {4{8'hF0}};
  data[8*(core%4)+:8] = {4'(ceiling), 4'(floor)};
  u_apb.write_masked(addr, data, 4'(1 << (core % 4)), u_apb.default_prot);
endtask

// Read one field of a core's level word
task automatic read_core_level(int unsigned core, output logic [31:0] data);
  u_apb.read(core_reg(core, CORE_LEVEL), data);
endtask
