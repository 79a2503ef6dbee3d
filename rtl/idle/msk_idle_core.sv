// Idle state machine of one core

module msk_idle_core
  import msk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic warm_rst,

    // Core handshakes
    input  logic idle_req,
    input  logic wake_event,
    input  logic ret_save_ack,
    input  logic ret_restore_ack,
    input  logic pwr_good,
    output logic core_clk_en,
    output logic core_iso,
    output logic ret_save,
    output logic ret_restore,
    output logic pwr_sw_on,

    // Configuration and block state
    input timer_t timeout_limit,
    input level_t wake_level,
    input logic   fault_clr,
    input level_t ceiling,
    input logic   clock_fault,
    input logic   clock_fresh,
    input logic   sequencer_ready,
    input logic   critical,
    input logic   window_close,
    input logic   window_done,

    // Wake request to the ramp limiter
    output logic   ramp_req,
    output level_t ramp_level,
    input  logic   ramp_grant,

    // State for the other units
    output idle_state_e state,
    output logic powered,
    output logic waking,
    output level_t cap,
    output logic fault
);

  localparam timer_t DWELL_LAST = TIMER_W'(WINDOW_CYCLES - 1);

  typedef enum logic [3:0] {
    CORE_ACTIVE          = 4'd0,
    CORE_CLOCK_GATED     = 4'd1,
    CORE_ISO_ON          = 4'd2,
    CORE_SAVE            = 4'd3,
    CORE_SAVE_RELEASE    = 4'd4,
    CORE_SWITCH_OFF      = 4'd5,
    CORE_POWER_GATED     = 4'd6,
    CORE_RAMP_POWER      = 4'd7,
    CORE_SWITCH_ON       = 4'd8,
    CORE_RESTORE         = 4'd9,
    CORE_RESTORE_RELEASE = 4'd10,
    CORE_RAMP_CLOCK      = 4'd11,
    CORE_CLOCK_WAIT      = 4'd12,
    CORE_FAULT_ENTRY     = 4'd13,
    CORE_FAULT_WAKE      = 4'd14
  } core_state_e;

  core_state_e state_q;
  core_state_e state_next;

  logic clk_en_q;
  logic iso_q;
  logic save_q;
  logic restore_q;
  logic switch_q;
  logic ramp_q;
  logic clk_en_next;
  logic iso_next;
  logic save_next;
  logic restore_next;
  logic switch_next;
  logic ramp_next;

  timer_t count_q;
  logic expired;
  logic dwell_done;
  logic timed_out;
  logic bad_state;
  logic clock_timeout;

  logic wake_seen;
  logic wake_go;
  logic crit_back;
  logic wake_pending_q;
  logic keeps_wake;
  logic resume_wake;
  logic wake_run_q;
  logic restore_due_q;
  logic wake_run_next;
  logic restore_due_next;
  logic armed_q;
  logic fault_q;
  level_t charged_q;
  level_t charge_level;

  logic active_now;
  logic in_wake;
  logic clean_q;
  logic full_q;
  logic hold_q;

  logic cold_reset;
  logic warm_reset;
  core_state_e warm_state;

  idle_state_e state_out_q;
  logic powered_q;
  logic waking_q;
  level_t cap_q;

  // Wake and timeout conditions
  // A power wake under a critical shutdown goes back to POWER_GATED with its switch open, at its
  // grant or, after a reset of the block alone, before it raises its request.
  assign wake_seen = wake_pending_q | wake_event;
  assign wake_go = wake_seen & ~critical;
  assign crit_back = critical && (ramp_grant || !ramp_q);
  assign expired = count_q >= timeout_limit;
  assign dwell_done = count_q == DWELL_LAST;

  // Next state
  always_comb begin
    state_next = state_q;
    timed_out = 1'b0;
    bad_state = 1'b0;
    clock_timeout = 1'b0;
    unique case (state_q)
      CORE_ACTIVE: begin
        if (idle_req && armed_q) state_next = CORE_CLOCK_GATED;
      end
      CORE_CLOCK_GATED: begin
        if (wake_go) state_next = CORE_RAMP_CLOCK;
        else if (idle_req && dwell_done) state_next = CORE_ISO_ON;
      end
      CORE_ISO_ON: begin
        if (wake_go) begin
          state_next = CORE_RAMP_CLOCK;
        end else if (!ret_save_ack) begin
          state_next = CORE_SAVE;
        end else if (expired) begin
          state_next = CORE_FAULT_ENTRY;
          timed_out  = 1'b1;
        end
      end
      CORE_SAVE: begin
        if (ret_save_ack) begin
          state_next = CORE_SAVE_RELEASE;
        end else if (expired) begin
          state_next = CORE_FAULT_ENTRY;
          timed_out  = 1'b1;
        end
      end
      CORE_SAVE_RELEASE: begin
        if (!ret_save_ack) begin
          state_next = wake_go ? CORE_RAMP_CLOCK : CORE_SWITCH_OFF;
        end else if (expired) begin
          state_next = CORE_FAULT_ENTRY;
          timed_out  = 1'b1;
        end
      end
      CORE_SWITCH_OFF: begin
        if (!pwr_good) begin
          state_next = CORE_POWER_GATED;
        end else if (expired) begin
          state_next = CORE_POWER_GATED;
          timed_out  = 1'b1;
        end
      end
      CORE_POWER_GATED: begin
        if (wake_go && !fault_q) state_next = CORE_RAMP_POWER;
      end
      CORE_RAMP_POWER: begin
        if (crit_back) state_next = CORE_POWER_GATED;
        else if (ramp_grant) state_next = CORE_SWITCH_ON;
      end
      CORE_SWITCH_ON: begin
        if (pwr_good && !ret_restore_ack) begin
          state_next = CORE_RESTORE;
        end else if (expired) begin
          state_next = CORE_FAULT_WAKE;
          timed_out  = 1'b1;
        end
      end
      CORE_RESTORE: begin
        if (ret_restore_ack) begin
          state_next = CORE_RESTORE_RELEASE;
        end else if (expired) begin
          state_next = CORE_FAULT_WAKE;
          timed_out  = 1'b1;
        end
      end
      CORE_RESTORE_RELEASE: begin
        if (!ret_restore_ack) begin
          state_next = CORE_CLOCK_WAIT;
        end else if (expired) begin
          state_next = CORE_FAULT_WAKE;
          timed_out  = 1'b1;
        end
      end
      CORE_RAMP_CLOCK: begin
        if (ramp_grant) state_next = CORE_CLOCK_WAIT;
      end
      // A fresh clock channel still holds its level from before reset, so charge the wake
      // again at the ceiling instead of waiting for a sequencer that may never run.
      CORE_CLOCK_WAIT: begin
        if (ceiling <= charged_q) begin
          state_next = CORE_ACTIVE;
        end else if (clock_fresh) begin
          state_next = CORE_RAMP_CLOCK;
        end else if (expired) begin
          state_next = CORE_FAULT_ENTRY;
          timed_out = 1'b1;
          clock_timeout = 1'b1;
        end
      end
      CORE_FAULT_ENTRY: begin
        if (fault_clr) state_next = CORE_CLOCK_GATED;
      end
      CORE_FAULT_WAKE: begin
        if (fault_clr) state_next = CORE_SWITCH_ON;
      end
      // Park the unused encoding with the fault raised. Send it to POWER_GATED when the switch is
      // off or unpowered, because only a granted wake may close the switch, and to FAULT_WAKE
      // when the domain still owes its restore, so that isolation stays on until the restore.
      default: begin
        if (!switch_q || !pwr_good) state_next = CORE_POWER_GATED;
        else if (restore_due_q) state_next = CORE_FAULT_WAKE;
        else state_next = CORE_FAULT_ENTRY;
        bad_state = 1'b1;
      end
    endcase
  end

  // Decode the outputs of the next state
  always_comb begin
    clk_en_next = state_next == CORE_ACTIVE;
    iso_next = !(state_next inside {CORE_ACTIVE, CORE_CLOCK_GATED, CORE_RAMP_CLOCK, CORE_CLOCK_WAIT});
    switch_next = !(state_next inside {CORE_SWITCH_OFF, CORE_POWER_GATED, CORE_RAMP_POWER});
    save_next = state_next == CORE_SAVE;
    restore_next = state_next == CORE_RESTORE;
    ramp_next = state_next inside {CORE_RAMP_POWER, CORE_RAMP_CLOCK};
    keeps_wake = state_next inside {CORE_CLOCK_GATED, CORE_ISO_ON, CORE_SAVE, CORE_SAVE_RELEASE,
                                    CORE_SWITCH_OFF, CORE_POWER_GATED, CORE_FAULT_ENTRY};
    wake_run_next = state_next inside {CORE_RAMP_POWER, CORE_SWITCH_ON, CORE_RESTORE,
                                       CORE_RESTORE_RELEASE, CORE_RAMP_CLOCK, CORE_CLOCK_WAIT,
                                       CORE_FAULT_WAKE};
    restore_due_next = state_next inside {CORE_SWITCH_OFF, CORE_POWER_GATED, CORE_RAMP_POWER,
                                          CORE_SWITCH_ON, CORE_RESTORE, CORE_RESTORE_RELEASE,
                                          CORE_FAULT_WAKE};
  end

  // Restart a wake that a clock timeout, a corrupted state or a critical shutdown interrupted
  assign resume_wake = clock_timeout || (bad_state && wake_run_q) ||
      (state_q == CORE_RAMP_POWER && crit_back);

  // Charge a faulted, uninitialized or fresh clock channel at its ceiling
  assign charge_level = (clock_fault || !sequencer_ready || clock_fresh) ? ceiling : wake_level;

  // Reset kinds
  assign cold_reset   = !rst_n && !warm_rst;
  assign warm_reset   = !rst_n && warm_rst;

  // Restart the handshakes that a reset of the block alone cuts
  always_comb begin
    unique case (state_q)
      CORE_SAVE: warm_state = CORE_ISO_ON;
      CORE_RESTORE: warm_state = CORE_SWITCH_ON;
      CORE_CLOCK_WAIT: warm_state = CORE_RAMP_CLOCK;
      default: warm_state = state_q;
    endcase
  end

  // State and port flops
  // A reset of the block alone keeps the switch, isolation and clock enable,
  // because the core domains are not reset with the block.
  always_ff @(posedge clk) begin
    if (warm_reset) begin
      state_q <= warm_state;
      save_q <= 1'b0;
      restore_q <= 1'b0;
      ramp_q <= 1'b0;
    end else if (cold_reset) begin
      state_q <= pwr_good ? CORE_ACTIVE : CORE_POWER_GATED;
      clk_en_q <= pwr_good;
      iso_q <= !pwr_good;
      switch_q <= pwr_good;
      save_q <= 1'b0;
      restore_q <= 1'b0;
      ramp_q <= 1'b0;
    end else begin
      state_q <= state_next;
      clk_en_q <= clk_en_next;
      iso_q <= iso_next;
      switch_q <= switch_next;
      save_q <= save_next;
      restore_q <= restore_next;
      ramp_q <= ramp_next;
    end
  end

  // Wait and dwell counter
  always_ff @(posedge clk) begin
    if (!rst_n || state_next != state_q) begin
      count_q <= '0;
    end else if (state_q == CORE_CLOCK_GATED) begin
      count_q <= idle_req ? count_q + TIMER_W'(1) : '0;
    end else if (state_q inside {CORE_ISO_ON, CORE_SAVE, CORE_SAVE_RELEASE, CORE_SWITCH_OFF,
                                 CORE_SWITCH_ON, CORE_RESTORE, CORE_RESTORE_RELEASE,
                                 CORE_CLOCK_WAIT}) begin
      count_q <= count_q + TIMER_W'(1);
    end
  end

  // Request bookkeeping, kept through a reset of the block alone
  always_ff @(posedge clk) begin
    if (cold_reset) begin
      wake_pending_q <= 1'b0;
      armed_q <= 1'b0;
      fault_q <= 1'b0;
      charged_q <= '0;
      wake_run_q <= 1'b0;
      restore_due_q <= !pwr_good;
    end else if (rst_n) begin
      wake_pending_q <= (wake_seen || resume_wake) && keeps_wake;
      wake_run_q <= wake_run_next;
      restore_due_q <= restore_due_next;
      armed_q <= (state_q == CORE_ACTIVE) && (armed_q || !idle_req);
      if (timed_out || bad_state) fault_q <= 1'b1;
      else if (fault_clr) fault_q <= 1'b0;
      if (ramp_next && !ramp_q) charged_q <= charge_level;
    end
  end

  // Wake hold until a whole active window is estimated
  assign active_now = state_q == CORE_ACTIVE;

  always_ff @(posedge clk) begin
    if (cold_reset) begin
      clean_q <= 1'b1;
      full_q  <= 1'b0;
      hold_q  <= 1'b0;
    end else if (warm_reset) begin
      clean_q <= 1'b1;
      full_q  <= 1'b0;
    end else begin
      clean_q <= window_close || (clean_q && active_now);
      full_q  <= active_now && ((window_close && clean_q) || (full_q && !window_done));
      hold_q  <= !active_now || (hold_q && !(window_done && full_q));
    end
  end

  // Outputs to the other units
  assign in_wake = state_q inside {CORE_RAMP_POWER, CORE_SWITCH_ON, CORE_RESTORE,
                                   CORE_RESTORE_RELEASE, CORE_RAMP_CLOCK, CORE_CLOCK_WAIT,
                                   CORE_FAULT_WAKE};

  always_ff @(posedge clk) begin
    if (cold_reset) begin
      state_out_q <= pwr_good ? IDLE_ACTIVE : IDLE_POWER_GATED;
      powered_q <= pwr_good;
      waking_q <= 1'b0;
      cap_q <= pwr_good ? LEVEL_W'(TOP_LEVEL) : '0;
    end else if (rst_n) begin
      unique case (state_q)
        CORE_ACTIVE: state_out_q <= IDLE_ACTIVE;
        CORE_CLOCK_GATED: state_out_q <= IDLE_CLOCK_GATED;
        CORE_POWER_GATED: state_out_q <= IDLE_POWER_GATED;
        default: state_out_q <= IDLE_TRANSITION;
      endcase
      powered_q <= switch_q && pwr_good;
      waking_q  <= in_wake || (active_now && hold_q);
      if (state_q == CORE_POWER_GATED) begin
        cap_q <= '0;
      end else if (active_now) begin
        cap_q <= hold_q ? wake_level : LEVEL_W'(TOP_LEVEL);
      end else if (in_wake) begin
        cap_q <= (charged_q < wake_level) ? charged_q : wake_level;
      end else begin
        cap_q <= wake_level;
      end
    end
  end

  // Ports follow power good during a power-on reset
  assign core_clk_en = cold_reset ? pwr_good : clk_en_q;
  assign core_iso = cold_reset ? !pwr_good : iso_q;
  assign pwr_sw_on = cold_reset ? pwr_good : switch_q;
  assign ret_save = save_q && rst_n;
  assign ret_restore = restore_q && rst_n;

  assign ramp_req = ramp_q && rst_n;
  assign ramp_level = charged_q;
  assign state = state_out_q;
  assign powered = powered_q;
  assign waking = waking_q;
  assign cap = cap_q;
  assign fault = fault_q;

endmodule
