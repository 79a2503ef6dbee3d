// Idle-state tests

// Idle-state registers and observation words
localparam logic [15:0] REG_IDLE_FAULT = 16'h0090;
localparam logic [15:0] REG_IDLE_TIMEOUT = 16'h0B00;
localparam logic [15:0] REG_IDLE_WAKE = 16'h0B04;
localparam int unsigned CORE_IDLE = 32'h804;
localparam int unsigned IRQ_IDLE_FAULT = 12;

// Device answer delay of the switch and retention models
localparam int unsigned IDLE_DELAY = 4;

// Wake timing with a lone ramp request: grant 4 cycles after the request,
// which rises in the cycle after the wake event
localparam int unsigned IDLE_GRANT = 1 + 4;

// Constant leakage grid entry and retention fraction of the idle tests
localparam int unsigned IDLE_LEAK = 16'h0800;
localparam int unsigned IDLE_RET = 64;

// Expected output changes of one core, relative to a base cycle
int unsigned expect_offset[$];
int unsigned expect_output[$];
bit expect_value[$];

// Add an expected output change
function automatic void expect_change(int unsigned offset, msk_tb_idle_pkg::output_e output_index,
                                      bit value);
  expect_offset.push_back(offset);
  expect_output.push_back(output_index);
  expect_value.push_back(value);
endfunction

// Compare the traced changes of a core with the expected ones, then forget both
function automatic void check_trace(int unsigned core, longint unsigned base, string what);
  int unsigned seen;
  int unsigned index;
  msk_tb_idle_pkg::output_e output_name;
  seen = 0;
  foreach (u_idle.trace_core[i]) begin
    if (u_idle.trace_core[i] != core) continue;
    output_name = msk_tb_idle_pkg::output_e'(u_idle.trace_output[i]);
    if (seen >= expect_offset.size()) begin
      report_error($sformatf(
                   "%s: core %0d extra change of %s to %0d at base + %0d",
                   what,
                   core,
                   output_name.name(),
                   u_idle.trace_value[i],
                   u_idle.trace_cycle[i] - base
                   ));
    end else begin
      index = seen;
      if (u_idle.trace_output[i] != expect_output[index] ||
          u_idle.trace_value[i] != expect_value[index] ||
          u_idle.trace_cycle[i] != base + expect_offset[index]) begin
        report_error($sformatf(
                     "%s: core %0d change %0d is %s to %0d at base + %0d, expected %s to %0d at base + %0d",
                     what,
                     core,
                     index,
                     output_name.name(),
                     u_idle.trace_value[i],
                     u_idle.trace_cycle[i] - base,
                     msk_tb_idle_pkg::output_e'(expect_output[index]),
                     expect_value[index],
                     expect_offset[index]
                     ));
      end
    end
    seen++;
  end
  if (seen < expect_offset.size()) begin
    report_error(
        $sformatf(
        "%s: core %0d made %0d of %0d expected changes", what, core, seen, expect_offset.size()));
  end
  $display("tb: cycle %0d %s: core %0d made %0d output changes", cycle, what, core, seen);
  expect_offset.delete();
  expect_output.delete();
  expect_value.delete();
endfunction

// Forget the traced changes and trace the given cores
function automatic void start_trace(logic [NUM_CORES-1:0] cores);
  u_idle.trace_core.delete();
  u_idle.trace_cycle.delete();
  u_idle.trace_output.delete();
  u_idle.trace_value.delete();
  u_idle.trace_mask = cores;
endfunction

// Expected changes of an entry from CLOCK_GATED to POWER_GATED, from the cycle
// in which isolation rises
function automatic void expect_entry(int unsigned iso);
  int unsigned save;
  int unsigned save_drop;
  int unsigned switch_off;
  save = iso + 1;
  save_drop = save + IDLE_DELAY + 1;
  switch_off = save_drop + IDLE_DELAY + 1;
  expect_change(iso, msk_tb_idle_pkg::OUT_ISO, 1'b1);
  expect_change(save, msk_tb_idle_pkg::OUT_SAVE, 1'b1);
  expect_change(save_drop, msk_tb_idle_pkg::OUT_SAVE, 1'b0);
  expect_change(switch_off, msk_tb_idle_pkg::OUT_SWITCH, 1'b0);
  expect_change(switch_off + IDLE_DELAY, msk_tb_idle_pkg::OUT_POWER_GOOD, 1'b0);
endfunction

// Expected changes of a wake from POWER_GATED, from the cycle in which the switch closes
function automatic void expect_power_wake(int unsigned switch_on);
  int unsigned good;
  int unsigned restore;
  int unsigned restore_drop;
  int unsigned iso_off;
  good = switch_on + IDLE_DELAY;
  restore = good + 1;
  restore_drop = restore + IDLE_DELAY + 1;
  iso_off = restore_drop + IDLE_DELAY + 1;
  expect_change(switch_on, msk_tb_idle_pkg::OUT_SWITCH, 1'b1);
  expect_change(good, msk_tb_idle_pkg::OUT_POWER_GOOD, 1'b1);
  expect_change(restore, msk_tb_idle_pkg::OUT_RESTORE, 1'b1);
  expect_change(restore_drop, msk_tb_idle_pkg::OUT_RESTORE, 1'b0);
  expect_change(iso_off, msk_tb_idle_pkg::OUT_ISO, 1'b0);
  expect_change(iso_off + 1, msk_tb_idle_pkg::OUT_CLK_EN, 1'b1);
endfunction

// Cycles from a power wake's switch-on to its clock enable
localparam int unsigned IDLE_POWER_WAKE = 3 * IDLE_DELAY + 4;

// Vector with one core's bit set
function automatic logic [NUM_CORES-1:0] one_core(int unsigned core);
  logic [NUM_CORES-1:0] bits;
  bits = '0;
  bits[core] = 1'b1;
  return bits;
endfunction

// Wait until a core reaches a model state
task automatic wait_idle_state(int unsigned core, msk_tb_idle_pkg::state_e target,
                               longint unsigned limit, string what);
  longint unsigned start;
  start = cycle;
  while (u_idle.state[core] != target && cycle - start < limit) @(negedge clk);
  if (u_idle.state[core] != target) begin
    report_error($sformatf(
                 "%s: core %0d in %s after %0d cycles, expected %s",
                 what,
                 core,
                 u_idle.state[core].name(),
                 limit,
                 target.name()
                 ));
  end
endtask

// Wait until every core of a set reaches a model state
task automatic wait_idle_all(logic [NUM_CORES-1:0] cores, msk_tb_idle_pkg::state_e target,
                             longint unsigned limit, string what);
  longint unsigned start;
  bit done;
  start = cycle;
  do begin
    done = 1'b1;
    for (int c = 0; c < core_count; c++) if (cores[c] && u_idle.state[c] != target) done = 1'b0;
    if (!done) @(negedge clk);
  end while (!done && cycle - start < limit);
  if (!done) begin
    for (int c = 0; c < core_count; c++) begin
      if (cores[c] && u_idle.state[c] != target) begin
        report_error($sformatf(
                     "%s: core %0d in %s after %0d cycles, expected %s",
                     what,
                     c,
                     u_idle.state[c].name(),
                     limit,
                     target.name()
                     ));
      end
    end
  end
endtask

// Raise the idle requests of a set of cores after a low cycle that arms them
task automatic raise_idle(logic [NUM_CORES-1:0] cores);
  idle_req = idle_req & ~cores;
  wait_cycles(2);
  idle_req = idle_req | cores;
endtask

// Take a set of cores from ACTIVE to POWER_GATED
task automatic power_gate(logic [NUM_CORES-1:0] cores);
  raise_idle(cores);
  wait_idle_all(cores, msk_tb_idle_pkg::ST_POWER_GATED, 3 * IDLE_GATE_LIMIT, "power gating");
  idle_req = idle_req & ~cores;
endtask

// Take a set of cores from ACTIVE to CLOCK_GATED and leave them there
task automatic clock_gate(logic [NUM_CORES-1:0] cores);
  raise_idle(cores);
  wait_idle_all(cores, msk_tb_idle_pkg::ST_CLOCK_GATED, 8, "clock gating");
  wait_cycles(20);
  idle_req = idle_req & ~cores;
endtask

// Entry limit: the 256-cycle count and the handshakes
localparam int unsigned IDLE_GATE_LIMIT = 256 + 16 * IDLE_DELAY + 64;

// Send a one-cycle wake event to a set of cores, returning its cycle
task automatic pulse_wake(logic [NUM_CORES-1:0] cores, output longint unsigned when);
  when = cycle;
  wake_event = cores;
  @(negedge clk);
  wake_event = '0;
endtask

// Read a core's idle word, which the checker compares with its model
task automatic read_idle(int unsigned core, output logic [31:0] data);
  u_apb.read(core_reg(core, CORE_IDLE), data);
endtask

// Read a core's idle word and check its state, powered and cap fields
task automatic check_idle_word(int unsigned core, idle_state_e state, bit powered, int unsigned cap,
                               string what);
  logic [31:0] data;
  read_idle(core, data);
  if (data[1:0] != state || data[4] != powered || data[19:16] != cap) begin
    report_error($sformatf(
                 "%s: CORE_IDLE[%0d] 0x%08h has state %0d powered %0d cap %0d, expected %0d %0d %0d",
                 what,
                 core,
                 data,
                 data[1:0],
                 data[4],
                 data[19:16],
                 state,
                 powered,
                 cap
                 ));
  end
endtask

// Leakage of a core with the constant grid, from its powered cycles
function automatic int unsigned idle_leakage(int unsigned powered);
  int unsigned weight;
  weight = powered + (((256 - powered) * IDLE_RET) >> 8);
  return (IDLE_LEAK * weight) >> 4;
endfunction

// Load the estimation bank with a constant leakage grid
task automatic load_idle_bank();
  for (int i = 0; i < int'(LEAK_ENTRIES); i++) bank_leak[BANK_SWAP][i] = IDLE_LEAK;
  bank_ret[BANK_SWAP] = IDLE_RET;
  load_bank(BANK_SWAP);
  $display("tb: cycle %0d constant leakage 0x%04h, retention fraction %0d/256", cycle, IDLE_LEAK,
           IDLE_RET);
endtask

// Read a core's estimate after the next commit and compare it with its powered cycles
task automatic check_idle_estimate(int unsigned core, string what, bit wait_commit = 1'b1);
  logic [31:0] power;
  logic [31:0] leakage;
  logic [31:0] activity;
  logic [31:0] level_word;
  int unsigned powered;
  int unsigned expected;
  if (wait_commit) wait_window_phase(COMMIT_DELAY + 8);
  powered  = u_idle.last_powered[core];
  expected = idle_leakage(powered);
  u_apb.read(core_reg(core, CORE_POWER), power);
  u_apb.read(core_reg(core, CORE_LEAKAGE), leakage);
  u_apb.read(core_reg(core, CORE_ACTIVITY), activity);
  u_apb.read(core_reg(core, CORE_LEVEL), level_word);
  $display(
      "tb: cycle %0d %s: core %0d powered %0d cycles, leakage 0x%06h power 0x%06h (expected 0x%06h)",
      cycle, what, core, powered, leakage[23:0], power[23:0], expected);
  if (leakage[23:0] != expected || power[23:0] != expected || activity[23:0] != 0) begin
    report_error($sformatf(
                 "%s: core %0d leakage 0x%06h power 0x%06h activity 0x%06h, expected 0x%06h 0x%06h 0",
                 what,
                 core,
                 leakage[23:0],
                 power[23:0],
                 activity[23:0],
                 expected,
                 expected
                 ));
  end
  if (level_word[24] != (powered < 256)) begin
    report_error($sformatf(
                 "%s: core %0d CORE_LEVEL.GATED %0d with %0d powered cycles",
                 what,
                 core,
                 level_word[24],
                 powered
                 ));
  end
endtask

// Read IDLE_FAULT, IRQ_STATUS.IDLE_FAULT and irq against a set of faulted cores
task automatic check_idle_faults(logic [NUM_CORES-1:0] faulted, string what);
  logic [31:0] data;
  logic [63:0] padded;
  padded = 64'(faulted);
  for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
    u_apb.read(REG_IDLE_FAULT + 16'(4 * w), data);
    if (data != padded[32*w+:32]) begin
      report_error(
          $sformatf(
          "%s: IDLE_FAULT[%0d] reads 0x%08h, expected 0x%08h", what, w, data, padded[32*w+:32]));
    end
  end
  u_apb.read_check(REG_IRQ_STATUS, 32'(faulted != 0) << IRQ_IDLE_FAULT, 32'(1 << IRQ_IDLE_FAULT),
                   $sformatf("IRQ_STATUS.IDLE_FAULT %s", what));
  wait_cycles(2);
  if (irq != (faulted != 0)) begin
    report_error($sformatf(
                 "%s: irq %0d with IDLE_FAULT enabled and faults 0x%0h", what, irq, faulted));
  end
endtask

// Reset, program the op-point table and the idle timeout, and follow the ramp settings
task automatic idle_bring_up();
  apply_reset();
  ramp_reset_values();
  u_idle.init_done = 1'b0;
  open_ramp_after_reset();
  u_idle.grant_limit = ramp_bound();
  program_op_table();
endtask

// Enable the loop with a high cap and wait for the initialization
task automatic idle_enable_loop();
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  enable_loop();
  wait_init_done(40000);
  u_idle.init_done = 1'b1;
endtask

// Transitions a test must take
int unsigned required_from[$];
int unsigned required_to[$];

function automatic void require(msk_tb_idle_pkg::state_e from, msk_tb_idle_pkg::state_e to);
  required_from.push_back(from);
  required_to.push_back(to);
endfunction

// Print the transitions taken and fail on a required one that was not
function automatic void check_transitions(string what);
  int unsigned kinds;
  msk_tb_idle_pkg::state_e from;
  msk_tb_idle_pkg::state_e to;
  u_idle.print_transitions(kinds);
  foreach (required_from[i]) begin
    from = msk_tb_idle_pkg::state_e'(required_from[i]);
    to   = msk_tb_idle_pkg::state_e'(required_to[i]);
    if (u_idle.transitions[from][to] == 0) begin
      report_error($sformatf("%s: transition %s -> %s never taken", what, from.name(), to.name()));
    end
  end
  $display(
      "tb: %0d kinds of transition taken, %0d CORE_IDLE words compared, %0d clock raises checked against the idle cap",
      kinds, u_idle.word_checks, u_idle.cap_checks);
  if (u_idle.word_checks == 0) report_error($sformatf("%s: no CORE_IDLE word compared", what));
  if (u_idle.errors != 0) $display("tb: %0d idle checker errors", u_idle.errors);
endfunction

`include "msk_tb_idle_cases.svh"
`include "msk_tb_rv_cases.svh"
`include "msk_tb_tel_tests.svh"

// Run a test of this file, telling whether the name is one of them
task automatic run_idle_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "idle_cycle": test_idle_cycle();
    "wake_all": test_wake_all();
    "reset_gated": test_reset_gated();
    "wake_clock_gated": test_wake_clock_gated();
    "idle_timeout": test_idle_timeout();
    "idle_races": test_idle_races();
    "energy": test_energy();
    "residency": test_residency();
    default: run_rv_test(name, known);
  endcase
endtask
