// Idle-state unit checker

module msk_idle_states_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input logic [NUM_CORES-1:0] ret_save,
    input logic [NUM_CORES-1:0] ret_save_ack,
    input logic [NUM_CORES-1:0] ret_restore,
    input logic [NUM_CORES-1:0] ret_restore_ack,
    input logic [NUM_CORES-1:0] pwr_sw_on,
    input logic [NUM_CORES-1:0] pwr_good,
    input logic [NUM_CORES-1:0] core_clk_en,
    input logic [NUM_CORES-1:0] core_iso,
    input logic [NUM_CORES-1:0] ramp_req,
    input logic [NUM_CORES-1:0] ramp_grant,
    input level_t [NUM_CORES-1:0] ramp_level,
    input level_t [NUM_CORES-1:0] ceiling,
    input logic [NUM_CORES-1:0] fault,
    input logic critical,
    input timer_t timeout_limit
);

  // Timed waits as the ports show them
  typedef enum logic [2:0] {
    WAIT_NONE,
    WAIT_ISOLATED,
    WAIT_SAVE,
    WAIT_RESTORE,
    WAIT_SWITCH_OFF,
    WAIT_CLOCK
  } wait_e;

  timer_t [NUM_CORES-1:0] save_cycles;
  timer_t [NUM_CORES-1:0] restore_cycles;
  logic   [NUM_CORES-1:0] saved;
  logic   [NUM_CORES-1:0] needs_restore;
  logic   [NUM_CORES-1:0] switch_prev;
  logic                   held_q;
  wait_e  [NUM_CORES-1:0] wait_kind;
  wait_e  [NUM_CORES-1:0] wait_prev;
  timer_t [NUM_CORES-1:0] wait_index;
  timer_t [NUM_CORES-1:0] wait_index_q;
  logic                   run_q;
  logic   [NUM_CORES-1:0] off_wait;
  logic   [NUM_CORES-1:0] off_wait_q;
  logic   [NUM_CORES-1:0] clock_wait;
  logic   [NUM_CORES-1:0] clock_wait_q;
  logic   [NUM_CORES-1:0] iso_prev;
  logic   [NUM_CORES-1:0] fault_prev;
  logic   [NUM_CORES-1:0] grant_prev;

  // Count the cycles each retention request has been high
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n || !ret_save[c]) save_cycles[c] <= '0;
      else save_cycles[c] <= save_cycles[c] + TIMER_W'(1);
      if (!rst_n || !ret_restore[c]) restore_cycles[c] <= '0;
      else restore_cycles[c] <= restore_cycles[c] + TIMER_W'(1);
    end
  end

  // Track a completed save and a domain that lost power
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      switch_prev[c] <= pwr_sw_on[c];
      if (!rst_n && !warm_rst) begin
        saved[c] <= 1'b0;
        needs_restore[c] <= !pwr_good[c];
      end else if (rst_n) begin
        if (ret_save[c] && ret_save_ack[c]) saved[c] <= 1'b1;
        else if (!core_iso[c] || (pwr_sw_on[c] && !switch_prev[c])) saved[c] <= 1'b0;
        if (!pwr_sw_on[c]) needs_restore[c] <= 1'b1;
        else if (ret_restore[c] && ret_restore_ack[c]) needs_restore[c] <= 1'b0;
      end
    end
  end

  // Classify each cycle of a core by the wait it is in
  // A wait ends when its kind changes. The switch-off wait starts when the switch opens and the
  // clock wait at a clock-gating grant or when isolation drops after a restore.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      off_wait[c] = !pwr_sw_on[c] && pwr_good[c] && !ramp_req[c] && !fault[c] &&
          (switch_prev[c] || off_wait_q[c]);
      clock_wait[c] = !core_iso[c] && !core_clk_en[c] && pwr_sw_on[c] && !ramp_req[c] &&
          !fault[c] && (grant_prev[c] || (iso_prev[c] && !fault_prev[c]) || clock_wait_q[c]);
      if (fault[c]) wait_kind[c] = WAIT_NONE;
      else if (ret_save[c]) wait_kind[c] = WAIT_SAVE;
      else if (ret_restore[c]) wait_kind[c] = WAIT_RESTORE;
      else if (core_iso[c] && pwr_sw_on[c] && !ramp_req[c]) wait_kind[c] = WAIT_ISOLATED;
      else if (off_wait[c]) wait_kind[c] = WAIT_SWITCH_OFF;
      else if (clock_wait[c]) wait_kind[c] = WAIT_CLOCK;
      else wait_kind[c] = WAIT_NONE;
      if (!run_q || wait_kind[c] == WAIT_NONE || wait_kind[c] != wait_prev[c]) begin
        wait_index[c] = '0;
      end else if (wait_index_q[c] != '1) begin
        wait_index[c] = wait_index_q[c] + TIMER_W'(1);
      end else begin
        wait_index[c] = wait_index_q[c];
      end
    end
  end

  // Count the cycles of each wait, restarting after every reset as the unit does
  always_ff @(posedge clk) begin
    run_q <= rst_n;
    for (int c = 0; c < NUM_CORES; c++) begin
      off_wait_q[c] <= off_wait[c];
      clock_wait_q[c] <= clock_wait[c];
      iso_prev[c] <= core_iso[c];
      fault_prev[c] <= fault[c];
      grant_prev[c] <= ramp_req[c] && ramp_grant[c] && pwr_sw_on[c];
      wait_prev[c] <= wait_kind[c];
      wait_index_q[c] <= wait_index[c];
    end
  end

  // Ports may still move at the edge that starts a reset of the block alone
  always_ff @(posedge clk) begin
    held_q <= !rst_n && warm_rst;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    // Retention handshakes
    save_held_until_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
      ret_save[c] && !ret_save_ack[c] |=> ret_save[c] || $rose(
        fault[c]
    ))
    else $error("core %0d: ret_save dropped without acknowledge or timeout", c);

    // A request still high was below the limit in the cycle before
    save_within_timeout :
    assert property (@(posedge clk) disable iff (!rst_n) ret_save[c] && $past(
        ret_save[c]
    ) |-> $past(
        save_cycles[c] < timeout_limit
    ))
    else $error("core %0d: ret_save held past the timeout", c);

    save_after_ack_low :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        ret_save[c]
    ) |-> !$past(
        ret_save_ack[c]
    ))
    else $error("core %0d: ret_save raised before its acknowledge fell", c);

    restore_held_until_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
      ret_restore[c] && !ret_restore_ack[c] |=> ret_restore[c] || $rose(
        fault[c]
    ))
    else $error("core %0d: ret_restore dropped without acknowledge or timeout", c);

    restore_within_timeout :
    assert property (@(posedge clk) disable iff (!rst_n) ret_restore[c] && $past(
        ret_restore[c]
    ) |-> $past(
        restore_cycles[c] < timeout_limit
    ))
    else $error("core %0d: ret_restore held past the timeout", c);

    restore_after_ack_low :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        ret_restore[c]
    ) |-> !$past(
        ret_restore_ack[c]
    ))
    else $error("core %0d: ret_restore raised before its acknowledge fell", c);

    // Entry order
    clock_off_while_isolated :
    assert property (@(posedge clk) disable iff (!rst_n) core_iso[c] |-> !core_clk_en[c])
    else $error("core %0d: clock enabled while isolated", c);

    clock_off_before_isolation :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        core_iso[c]
    ) |-> !$past(
        core_clk_en[c]
    ))
    else $error("core %0d: isolation on in the cycle the clock stopped", c);

    isolation_before_save :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        ret_save[c]
    ) |-> $past(
        core_iso[c]
    ) && core_iso[c])
    else $error("core %0d: ret_save raised without isolation", c);

    save_before_switch_off :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(pwr_sw_on[c]) |-> saved[c])
    else $error("core %0d: power switch opened without a completed save", c);

    // Wake order
    grant_before_switch_on :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        pwr_sw_on[c]
    ) |-> $past(
        ramp_req[c] && ramp_grant[c]
    ))
    else $error("core %0d: power switch closed without a wake grant", c);

    power_good_before_restore :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        ret_restore[c]
    ) |-> $past(
        pwr_sw_on[c] && pwr_good[c]
    ))
    else $error("core %0d: ret_restore raised before power good", c);

    restore_before_isolation_off :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(core_iso[c]) |-> !needs_restore[c])
    else $error("core %0d: isolation dropped before the restore", c);

    isolation_off_before_clock :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        core_clk_en[c]
    ) |-> !$past(
        core_iso[c]
    ))
    else $error("core %0d: clock enabled in the cycle isolation dropped", c);

    clock_within_charged_level :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        core_clk_en[c]
    ) |-> $past(
        ceiling[c] <= ramp_level[c]
    ))
    else $error("core %0d: clock enabled above the charged level", c);

    // Ramp request rules
    ramp_held_until_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      ramp_req[c] && !ramp_grant[c] |=> ramp_req[c] && $stable(
        ramp_level[c]
    ))
    else $error("core %0d: ramp request dropped or changed before its grant", c);

    ramp_drops_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n) ramp_req[c] && ramp_grant[c] |=> !ramp_req[c])
    else $error("core %0d: ramp request held after its grant", c);

    // Every timed wait ends or faults within the timeout
    wait_within_timeout :
    assert property (@(posedge clk) disable iff (!rst_n) wait_index[c] != '0 |-> $past(
        wait_index[c] < timeout_limit
    ))
    else $error("core %0d: %s wait held past the timeout", c, wait_kind[c].name());

    // Outputs during reset
    reset_follows_power_good :
    assert property (@(posedge clk)
      !rst_n && !warm_rst |-> pwr_sw_on[c] == pwr_good[c] && core_clk_en[c] == pwr_good[c] &&
        core_iso[c] == !pwr_good[c] && !ret_save[c] && !ret_restore[c] && !ramp_req[c])
    else $error("core %0d: outputs do not follow power good during a power-on reset", c);

    // Critical shutdown, also in every cycle of a reset of the block alone and the first after it
    switch_open_while_critical :
    assert property (@(posedge clk) disable iff (!rst_n && !warm_rst)
      critical && !pwr_sw_on[c] |=> !pwr_sw_on[c])
    else $error("core %0d: power switch closed under a critical shutdown", c);

    no_power_wake_while_critical :
    assert property (@(posedge clk) disable iff (!rst_n && !warm_rst)
      critical && !pwr_sw_on[c] && !ramp_req[c] |=> !ramp_req[c])
    else $error("core %0d: power wake requested under a critical shutdown", c);

    warm_reset_holds :
    assert property (@(posedge clk) !rst_n && warm_rst && held_q |-> $stable(
        pwr_sw_on[c]
    ) && $stable(
        core_clk_en[c]
    ) && $stable(
        core_iso[c]
    ) && !ret_save[c] && !ret_restore[c] && !ramp_req[c])
    else $error("core %0d: switch, clock or isolation changed in a reset of the block alone", c);
  end

endmodule

bind msk_idle_states msk_idle_states_chk #(
    .NUM_CORES(NUM_CORES)
) u_idle_states_chk (
    .clk(clk),
    .rst_n(rst_n),
    .warm_rst(warm_rst),
    .ret_save(ret_save),
    .ret_save_ack(ret_save_ack),
    .ret_restore(ret_restore),
    .ret_restore_ack(ret_restore_ack),
    .pwr_sw_on(pwr_sw_on),
    .pwr_good(pwr_good),
    .core_clk_en(core_clk_en),
    .core_iso(core_iso),
    .ramp_req(ramp.req),
    .ramp_grant(ramp.grant),
    .ramp_level(ramp.to_level),
    .ceiling(opstate.ceiling),
    .fault(status.idle_fault),
    .critical(temp.critical),
    .timeout_limit(timeout_limit_q)
);
