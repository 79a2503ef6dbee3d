// Idle state cover points

module msk_tb_cover_idle #(
    parameter int unsigned STATE_W = 4,
    parameter logic [STATE_W-1:0] ACTIVE = '0,
    parameter logic [STATE_W-1:0] CLOCK_GATED = '0,
    parameter logic [STATE_W-1:0] ISO_ON = '0,
    parameter logic [STATE_W-1:0] SAVE = '0,
    parameter logic [STATE_W-1:0] SAVE_RELEASE = '0,
    parameter logic [STATE_W-1:0] SWITCH_OFF = '0,
    parameter logic [STATE_W-1:0] POWER_GATED = '0,
    parameter logic [STATE_W-1:0] RAMP_POWER = '0,
    parameter logic [STATE_W-1:0] SWITCH_ON = '0,
    parameter logic [STATE_W-1:0] RESTORE = '0,
    parameter logic [STATE_W-1:0] RESTORE_RELEASE = '0,
    parameter logic [STATE_W-1:0] RAMP_CLOCK = '0,
    parameter logic [STATE_W-1:0] CLOCK_WAIT = '0,
    parameter logic [STATE_W-1:0] FAULT_ENTRY = '0,
    parameter logic [STATE_W-1:0] FAULT_WAKE = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [STATE_W-1:0] state,
    input logic [STATE_W-1:0] next,
    input logic timed_out
);

  // Entry
  c_idle_active_to_clock_gated :
  cover property (@(posedge clk) disable iff (!rst_n) state == ACTIVE && next == CLOCK_GATED);
  c_idle_clock_gated_to_iso_on :
  cover property (@(posedge clk) disable iff (!rst_n) state == CLOCK_GATED && next == ISO_ON);
  c_idle_iso_on_to_save :
  cover property (@(posedge clk) disable iff (!rst_n) state == ISO_ON && next == SAVE);
  c_idle_save_to_save_release :
  cover property (@(posedge clk) disable iff (!rst_n) state == SAVE && next == SAVE_RELEASE);
  c_idle_save_release_to_switch_off :
  cover property (@(posedge clk) disable iff (!rst_n) state == SAVE_RELEASE && next == SWITCH_OFF);
  c_idle_switch_off_to_power_gated :
  cover property (@(posedge clk) disable iff (!rst_n)
    state == SWITCH_OFF && next == POWER_GATED && !timed_out);

  // Wake from clock gating and from an entry in progress
  c_idle_clock_gated_to_ramp_clock :
  cover property (@(posedge clk) disable iff (!rst_n) state == CLOCK_GATED && next == RAMP_CLOCK);
  c_idle_iso_on_to_ramp_clock :
  cover property (@(posedge clk) disable iff (!rst_n) state == ISO_ON && next == RAMP_CLOCK);
  c_idle_save_release_to_ramp_clock :
  cover property (@(posedge clk) disable iff (!rst_n) state == SAVE_RELEASE && next == RAMP_CLOCK);
  c_idle_ramp_clock_to_clock_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == RAMP_CLOCK && next == CLOCK_WAIT);

  // Wake from power gating
  c_idle_power_gated_to_ramp_power :
  cover property (@(posedge clk) disable iff (!rst_n) state == POWER_GATED && next == RAMP_POWER);
  c_idle_ramp_power_to_switch_on :
  cover property (@(posedge clk) disable iff (!rst_n) state == RAMP_POWER && next == SWITCH_ON);
  c_idle_switch_on_to_restore :
  cover property (@(posedge clk) disable iff (!rst_n) state == SWITCH_ON && next == RESTORE);
  c_idle_restore_to_restore_release :
  cover property (@(posedge clk) disable iff (!rst_n) state == RESTORE && next == RESTORE_RELEASE);
  c_idle_restore_release_to_clock_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    state == RESTORE_RELEASE && next == CLOCK_WAIT);
  c_idle_clock_wait_to_active :
  cover property (@(posedge clk) disable iff (!rst_n) state == CLOCK_WAIT && next == ACTIVE);

  // Acknowledge timeouts
  c_idle_timeout_iso_on :
  cover property (@(posedge clk) disable iff (!rst_n) state == ISO_ON && timed_out);
  c_idle_timeout_save :
  cover property (@(posedge clk) disable iff (!rst_n) state == SAVE && timed_out);
  c_idle_timeout_save_release :
  cover property (@(posedge clk) disable iff (!rst_n) state == SAVE_RELEASE && timed_out);
  c_idle_timeout_switch_off :
  cover property (@(posedge clk) disable iff (!rst_n) state == SWITCH_OFF && timed_out);
  c_idle_timeout_switch_on :
  cover property (@(posedge clk) disable iff (!rst_n) state == SWITCH_ON && timed_out);
  c_idle_timeout_restore :
  cover property (@(posedge clk) disable iff (!rst_n) state == RESTORE && timed_out);
  c_idle_timeout_restore_release :
  cover property (@(posedge clk) disable iff (!rst_n) state == RESTORE_RELEASE && timed_out);

  // Fault clears
  c_idle_fault_entry_to_clock_gated :
  cover property (@(posedge clk) disable iff (!rst_n) state == FAULT_ENTRY && next == CLOCK_GATED);
  c_idle_fault_wake_to_switch_on :
  cover property (@(posedge clk) disable iff (!rst_n) state == FAULT_WAKE && next == SWITCH_ON);

endmodule

// Pass the state codes from the core's own enumeration
bind msk_idle_core msk_tb_cover_idle #(
    .STATE_W($bits(state_q)),
    .ACTIVE(CORE_ACTIVE),
    .CLOCK_GATED(CORE_CLOCK_GATED),
    .ISO_ON(CORE_ISO_ON),
    .SAVE(CORE_SAVE),
    .SAVE_RELEASE(CORE_SAVE_RELEASE),
    .SWITCH_OFF(CORE_SWITCH_OFF),
    .POWER_GATED(CORE_POWER_GATED),
    .RAMP_POWER(CORE_RAMP_POWER),
    .SWITCH_ON(CORE_SWITCH_ON),
    .RESTORE(CORE_RESTORE),
    .RESTORE_RELEASE(CORE_RESTORE_RELEASE),
    .RAMP_CLOCK(CORE_RAMP_CLOCK),
    .CLOCK_WAIT(CORE_CLOCK_WAIT),
    .FAULT_ENTRY(CORE_FAULT_ENTRY),
    .FAULT_WAKE(CORE_FAULT_WAKE)
) u_tb_cover_idle (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .next(state_next),
    .timed_out(timed_out)
);
