// Idle-state checker

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_idle_check
  import msk_pkg::*;
  import msk_tb_pkg::*;
  import msk_tb_idle_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pwrite,
    input logic pslverr,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic [APB_STRB_W-1:0] pstrb,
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
    input logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code,
    input logic [NUM_CORES-1:0] clkgen_req,
    input logic [NUM_CORES-1:0] clkgen_ack,
    input logic crit_shutdown,
    input int unsigned core_level[NUM_CORES]
);

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;

  localparam logic [15:0] ADDR_CLK_TIMEOUT = 16'h0060;
  localparam logic [15:0] ADDR_CLK_STRAY = 16'h0068;
  localparam logic [15:0] ADDR_IDLE_FAULT = 16'h0090;
  localparam logic [15:0] ADDR_IDLE_TIMEOUT = 16'h0B00;
  localparam logic [15:0] ADDR_IDLE_WAKE = 16'h0B04;
  localparam logic [15:0] ADDR_CORE_IDLE = 16'h4804;
  localparam int unsigned GATE_CYCLES = 256;
  localparam int unsigned TIMEOUT_RESET = 32'h1000;
  localparam int unsigned HISTORY = 8;

  // Estimate commit after each window close, from the estimator's schedule
  localparam int unsigned COMMIT_CYCLES = (NUM_CORES > 16) ? 152 : 48;

  // Shortest ramp latency and the clock step after a grant
  localparam int unsigned FIRST_GRANT = 4;


  // Settings, changed by the tests
  bit init_done;
  int unsigned grant_limit;
  bit verbose;

  // Configuration as the block holds it, rebuilt from the bus
  int unsigned timeout_cycles;
  int unsigned timeout_next;
  longint unsigned timeout_from;
  int unsigned wake_level;
  int unsigned wake_level_before;

  // Model state per core, as it stands in the present cycle
  state_e state[NUM_CORES];
  state_e state_before[NUM_CORES];
  int unsigned wait_count[NUM_CORES];
  int unsigned gate_count[NUM_CORES];
  longint unsigned state_start[NUM_CORES];
  bit armed[NUM_CORES];
  bit wake_remembered[NUM_CORES];
  bit fault[NUM_CORES];
  bit hold[NUM_CORES];
  bit hold_before[NUM_CORES];
  bit window_active[NUM_CORES];
  bit closed_active[NUM_CORES];
  int unsigned charged[NUM_CORES];
  longint unsigned wake_start[NUM_CORES];
  bit lost[NUM_CORES];
  bit powered_before[NUM_CORES];

  // Clock channel as the sequencer tracks it, rebuilt from the ports
  int unsigned ceiling[NUM_CORES];
  int unsigned ceiling_next[NUM_CORES];
  bit ceiling_update[NUM_CORES];
  int unsigned requested[NUM_CORES];
  bit clock_fault[NUM_CORES];
  bit clock_req_before[NUM_CORES];
  bit clock_acked[NUM_CORES];
  bit clock_ack_before[NUM_CORES];
  bit clock_asked[NUM_CORES];
  longint unsigned ceiling_high_cycle[NUM_CORES];
  int unsigned cap_history[NUM_CORES][HISTORY];

  // Last change of each output, and powered cycles of the window as idle.powered shows them
  longint unsigned out_change[NUM_CORES][NUM_OUTPUTS];
  logic [NUM_OUTPUTS-1:0] out_before[NUM_CORES];
  int unsigned powered_count[NUM_CORES];
  int unsigned last_powered[NUM_CORES];
  longint unsigned reset_end;

  // Expected CORE_IDLE words of recent cycles
  logic [31:0] word_history[NUM_CORES][HISTORY];

  // Results for the tests
  longint unsigned cycle;
  longint unsigned since_reset;
  longint unsigned errors;
  longint unsigned word_checks;
  longint unsigned transitions[NUM_STATES][NUM_STATES];
  longint unsigned timeouts;
  longint unsigned power_grants;
  longint unsigned clock_wakes;
  longint unsigned grant_cycle[$];
  int unsigned grant_core[$];
  longint unsigned grant_request[$];
  int unsigned grant_charged[$];
  longint unsigned clock_on_cycle[NUM_CORES];
  longint unsigned worst_grant_wait;
  longint unsigned cap_checks;

  // Output changes of the traced cores, in order
  logic [NUM_CORES-1:0] trace_mask;
  int unsigned trace_core[$];
  longint unsigned trace_cycle[$];
  int unsigned trace_output[$];
  bit trace_value[$];

  // Residency as idle.state shows it, and its copy at the last snapshot
  localparam logic [15:0] ADDR_TEL_CTRL = 16'h6000;
  longint unsigned residency[NUM_CORES][3];
  longint unsigned residency_snap[NUM_CORES][3];
  longint unsigned snapshot_cycle;
  longint unsigned snapshots;

  // Fault set by the step in progress
  bit fault_set;

  // Access phase of the present APB transfer
  longint unsigned access_start;
  bit access_before;

  initial begin
    init_done = 1'b0;
    grant_limit = 100000;
    verbose = 1'b0;
    cycle = 0;
    since_reset = 0;
    errors = 0;
    word_checks = 0;
    timeouts = 0;
    power_grants = 0;
    clock_wakes = 0;
    worst_grant_wait = 0;
    cap_checks = 0;
    access_start = 0;
    access_before = 1'b0;
    for (int i = 0; i < int'(NUM_STATES); i++) begin
      for (int j = 0; j < int'(NUM_STATES); j++) transitions[i][j] = 0;
    end
    reset_config();
    reset_end = 0;
    trace_mask = '0;
    snapshot_cycle = 0;
    snapshots = 0;
    for (int c = 0; c < core_count; c++) begin
      reset_core(c, 1'b1);
      out_before[c] = '0;
      powered_count[c] = 0;
      last_powered[c] = 0;
      for (int k = 0; k < int'(NUM_OUTPUTS); k++) out_change[c][k] = 0;
      clock_on_cycle[c]   = 0;
      clock_req_before[c] = 1'b0;
      clock_ack_before[c] = 1'b0;
    end
  end

  // Report a mismatch and stop following the core until the next reset
  function automatic void fail(int unsigned core, string text);
    errors++;
    report_error($sformatf("idle: cycle %0d core %0d %s", cycle, core, text));
  endfunction

  // Configuration reset values
  function automatic void reset_config();
    timeout_cycles = TIMEOUT_RESET;
    timeout_next = TIMEOUT_RESET;
    timeout_from = 0;
    wake_level = 0;
    wake_level_before = 0;
  endfunction

  // Drop the core's clock ceiling and its pending request
  function automatic void reset_ceiling(int unsigned core);
    ceiling[core] = TOP_LEVEL;
    ceiling_update[core] = 1'b0;
    ceiling_next[core] = TOP_LEVEL;
    requested[core] = TOP_LEVEL;
    clock_fault[core] = 1'b0;
    clock_acked[core] = 1'b0;
    clock_asked[core] = 1'b0;
    ceiling_high_cycle[core] = 0;
  endfunction

  // Start a core as the last reset edge leaves it
  function automatic void reset_core(int unsigned core, bit powered);
    state[core] = powered ? ST_ACTIVE : ST_POWER_GATED;
    state_before[core] = state[core];
    wait_count[core] = 0;
    gate_count[core] = 0;
    state_start[core] = cycle + 1;
    armed[core] = 1'b0;
    wake_remembered[core] = 1'b0;
    fault[core] = 1'b0;
    hold[core] = 1'b0;
    hold_before[core] = 1'b0;
    window_active[core] = 1'b1;
    closed_active[core] = 1'b0;
    charged[core] = TOP_LEVEL;
    wake_start[core] = 0;
    lost[core] = 1'b0;
    powered_before[core] = powered;
    reset_ceiling(core);
    for (int i = 0; i < int'(HISTORY); i++) begin
      word_history[core][i] = '0;
      cap_history[core][i]  = TOP_LEVEL;
    end
  endfunction

  // Keep a core through a reset of the block alone, restarting a cut handshake
  function automatic void warm_core(int unsigned core);
    state_e kept;
    kept = state[core];
    case (kept)
      ST_SAVE: kept = ST_ISO_ON;
      ST_RESTORE: kept = ST_SWITCH_ON;
      ST_CLOCK_WAIT: kept = ST_WAKE_CLOCK;
      default: ;
    endcase
    if (kept != state[core]) transitions[state[core]][kept]++;
    state[core] = kept;
    wait_count[core] = 0;
    gate_count[core] = 0;
    state_start[core] = cycle + 1;
    window_active[core] = 1'b1;
    closed_active[core] = 1'b0;
    if (kept inside {ST_RAMP_POWER, ST_WAKE_CLOCK}) begin
      charged[core] = TOP_LEVEL;
      wake_start[core] = cycle + 2;
    end
    reset_ceiling(core);
  endfunction

  // Port outputs of a state: clock enable, isolation, switch, save, restore
  function automatic logic [4:0] state_outputs(state_e s);
    case (s)
      ST_ACTIVE: return 5'b10100;
      ST_CLOCK_GATED, ST_WAKE_CLOCK, ST_CLOCK_WAIT: return 5'b00100;
      ST_SAVE: return 5'b01110;
      ST_RESTORE: return 5'b01101;
      ST_SWITCH_OFF, ST_POWER_GATED, ST_RAMP_POWER: return 5'b01000;
      default: return 5'b01100;
    endcase
  endfunction

  // Value of idle.state for a state
  function automatic idle_state_e state_code(state_e s);
    case (s)
      ST_ACTIVE: return IDLE_ACTIVE;
      ST_CLOCK_GATED: return IDLE_CLOCK_GATED;
      ST_POWER_GATED: return IDLE_POWER_GATED;
      default: return IDLE_TRANSITION;
    endcase
  endfunction

  // Tell whether a state belongs to a wake
  function automatic bit wake_state(state_e s);
    return s inside {ST_RAMP_POWER, ST_SWITCH_ON, ST_RESTORE, ST_RESTORE_RELEASE, ST_WAKE_CLOCK,
                     ST_CLOCK_WAIT, ST_FAULT_WAKE};
  endfunction

  // Tell whether a state waits for an acknowledge with a timeout
  function automatic bit ack_wait(state_e s);
    return s inside {ST_ISO_ON, ST_SAVE, ST_SAVE_RELEASE, ST_SWITCH_OFF, ST_SWITCH_ON, ST_RESTORE,
                     ST_RESTORE_RELEASE};
  endfunction

  // Idle cap of a state, as the chapter's table gives it
  function automatic int unsigned state_cap(int unsigned core, state_e s, bit held,
                                            int unsigned level);
    int unsigned lower;
    lower = (level < charged[core]) ? level : charged[core];
    case (s)
      ST_POWER_GATED: return 0;
      ST_ACTIVE: return held ? level : TOP_LEVEL;
      ST_CLOCK_GATED, ST_ISO_ON, ST_SAVE, ST_SAVE_RELEASE, ST_SWITCH_OFF, ST_FAULT_ENTRY:
      return level;
      default: return lower;
    endcase
  endfunction

  // Port outputs of a core in this cycle
  function automatic logic [4:0] port_outputs(int unsigned core);
    return {core_clk_en[core], core_iso[core], pwr_sw_on[core], ret_save[core], ret_restore[core]};
  endfunction

  // Outputs and power good of a core, indexed by output_e
  function automatic logic [NUM_OUTPUTS-1:0] all_outputs(int unsigned core);
    return {
      pwr_good[core],
      ret_restore[core],
      ret_save[core],
      pwr_sw_on[core],
      core_iso[core],
      core_clk_en[core]
    };
  endfunction

  // Level a clock code stands for, 15 when unknown
  function automatic int unsigned code_level(int unsigned core);
    int level;
    level = clk_code_level(clkgen_code[core*CLK_CODE_W+:CLK_CODE_W]);
    return (level < 0) ? TOP_LEVEL : level;
  endfunction

  // Enter a state whose first cycle is given
  function automatic void enter_at(int unsigned core, state_e next, longint unsigned first);
    transitions[state[core]][next]++;
    if (verbose) begin
      $display("idle: cycle %0d core %0d %s -> %s", first, core, state[core].name(), next.name());
    end
    state[core] = next;
    wait_count[core] = 0;
    gate_count[core] = 0;
    state_start[core] = first;
    if (next == ST_ACTIVE) armed[core] = 1'b0;

    // A clock channel with no request since reset holds the state from before it, so the wake
    // takes the ceiling as its charge and its clock needs no wait for the loop
    if (next == ST_CLOCK_WAIT && !clock_asked[core]) charged[core] = ceiling[core];
  endfunction

  // Enter a state at the edge that ends this cycle
  function automatic void enter(int unsigned core, state_e next);
    enter_at(core, next, cycle + 1);
  endfunction

  // Start a wake in this cycle with the charged level of the chapter
  function automatic void start_wake(int unsigned core, state_e next);
    charged[core] = (clock_fault[core] || !init_done || !clock_asked[core]) ? ceiling[core] :
        wake_level;
    wake_start[core] = cycle + 1;
    wake_remembered[core] = 1'b0;
    enter(core, next);
  endfunction

  // Resolve a state change that only the ports show
  function automatic bit resolve_hidden(int unsigned core, logic [4:0] seen);
    longint unsigned waited;
    case (state[core])
      ST_RAMP_POWER: begin
        if (seen != state_outputs(ST_SWITCH_ON)) return 1'b0;
        waited = cycle - 1 - wake_start[core];
        if (waited < FIRST_GRANT) fail(core, $sformatf("wake grant after %0d cycles", waited));
        if (waited > worst_grant_wait) worst_grant_wait = waited;
        power_grants++;
        grant_cycle.push_back(cycle - 1);
        grant_core.push_back(core);
        grant_request.push_back(wake_start[core]);
        grant_charged.push_back(charged[core]);
        enter_at(core, ST_SWITCH_ON, cycle);
        return 1'b1;
      end
      ST_WAKE_CLOCK, ST_CLOCK_WAIT: begin
        if (seen != state_outputs(ST_ACTIVE)) return 1'b0;
        waited = cycle - wake_start[core];
        if (state[core] == ST_WAKE_CLOCK && waited < FIRST_GRANT + 2) begin
          fail(core, $sformatf("clock enabled %0d cycles after its ramp request", waited));
        end
        if (state[core] == ST_CLOCK_WAIT && cycle < state_start[core] + 1) begin
          fail(core, "clock enabled in the cycle isolation dropped");
        end
        check_clock_safe(core);
        clock_wakes++;
        clock_on_cycle[core] = cycle;
        enter_at(core, ST_ACTIVE, cycle);
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  // A clock may come back only below the charged level
  function automatic void check_clock_safe(int unsigned core);
    if (ceiling[core] > charged[core]) begin
      fail(
          core, $sformatf(
          "clock enabled with ceiling %0d above the charged level %0d", ceiling[core], charged[core]
          ));
    end
    if (core_level[core] > charged[core]) begin
      fail(core, $sformatf(
           "clock enabled with the generator at level %0d above the charged level %0d",
           core_level[core],
           charged[core]
           ));
    end
    if (clkgen_req[core] && code_level(core) > charged[core]) begin
      fail(core, $sformatf(
           "clock enabled while level %0d is requested, charged level %0d",
           code_level(
               core
           ),
           charged[core]
           ));
    end
  endfunction

  // Hidden states must end within the grant limit or once the ceiling allows
  function automatic void check_hidden_bound(int unsigned core);
    longint unsigned allowed;
    case (state[core])
      ST_RAMP_POWER: allowed = wake_start[core] + grant_limit + 1;
      ST_WAKE_CLOCK: begin
        allowed = wake_start[core] + grant_limit + 2;
        if (ceiling_high_cycle[core] + 4 > allowed) allowed = ceiling_high_cycle[core] + 4;
      end
      ST_CLOCK_WAIT: begin
        allowed = state_start[core] + 1;
        if (ceiling_high_cycle[core] + 4 > allowed) allowed = ceiling_high_cycle[core] + 4;
      end
      default: return;
    endcase
    if (cycle > allowed) begin
      fail(core, $sformatf(
           "still in %s %0d cycles after the wake started (ceiling %0d, charged %0d)",
           state[core].name(),
           cycle - wake_start[core],
           ceiling[core],
           charged[core]
           ));
      lost[core] = 1'b1;
    end
  endfunction

  // Compute the state for the next cycle from this cycle's inputs
  function automatic void step_state(int unsigned core, bit clear);
    bit wake;
    bit gating;
    bit timed_out;
    int unsigned limit;

    wake  = (wake_event[core] || wake_remembered[core]) && !crit_shutdown;
    limit = (timeout_cycles == 0) ? 1 : timeout_cycles;
    if (ack_wait(state[core])) wait_count[core]++;
    timed_out = ack_wait(state[core]) && wait_count[core] >= limit;
    gating = 1'b0;

    // Remember wake events outside the active and wake states
    if (state[core] != ST_ACTIVE && !wake_state(state[core]) && wake_event[core]) begin
      wake_remembered[core] = 1'b1;
    end

    case (state[core])
      ST_ACTIVE: begin
        if (idle_req[core] && armed[core]) begin
          gating = 1'b1;
          if (wake_event[core]) wake_remembered[core] = 1'b1;
          enter(core, ST_CLOCK_GATED);
        end else if (!idle_req[core]) begin
          armed[core] = 1'b1;
        end
      end
      ST_CLOCK_GATED: begin
        if (wake) begin
          start_wake(core, ST_WAKE_CLOCK);
        end else if (idle_req[core]) begin
          gate_count[core]++;
          if (gate_count[core] >= GATE_CYCLES) enter(core, ST_ISO_ON);
        end else begin
          gate_count[core] = 0;
        end
      end
      ST_ISO_ON: begin
        if (wake) start_wake(core, ST_WAKE_CLOCK);
        else if (!ret_save_ack[core]) enter(core, ST_SAVE);
        else if (timed_out) timeout(core, ST_FAULT_ENTRY);
      end
      ST_SAVE: begin
        if (ret_save_ack[core]) enter(core, ST_SAVE_RELEASE);
        else if (timed_out) timeout(core, ST_FAULT_ENTRY);
      end
      ST_SAVE_RELEASE: begin
        if (!ret_save_ack[core] && wake) start_wake(core, ST_WAKE_CLOCK);
        else if (!ret_save_ack[core]) enter(core, ST_SWITCH_OFF);
        else if (timed_out) timeout(core, ST_FAULT_ENTRY);
      end
      ST_SWITCH_OFF: begin
        if (!pwr_good[core]) enter(core, ST_POWER_GATED);
        else if (timed_out) timeout(core, ST_POWER_GATED);
      end
      ST_POWER_GATED: begin
        if (wake && !fault[core]) start_wake(core, ST_RAMP_POWER);
      end
      ST_SWITCH_ON: begin
        if (pwr_good[core] && !ret_restore_ack[core]) enter(core, ST_RESTORE);
        else if (timed_out) timeout(core, ST_FAULT_WAKE);
      end
      ST_RESTORE: begin
        if (ret_restore_ack[core]) enter(core, ST_RESTORE_RELEASE);
        else if (timed_out) timeout(core, ST_FAULT_WAKE);
      end
      ST_RESTORE_RELEASE: begin
        if (!ret_restore_ack[core]) enter(core, ST_CLOCK_WAIT);
        else if (timed_out) timeout(core, ST_FAULT_WAKE);
      end
      ST_FAULT_ENTRY: begin
        if (clear) enter(core, ST_CLOCK_GATED);
      end
      ST_FAULT_WAKE: begin
        if (clear) enter(core, ST_SWITCH_ON);
      end
      default: ;
    endcase

    // A wake event in ACTIVE or during a wake is dropped
    if (!gating && (state_before[core] == ST_ACTIVE || wake_state(state_before[core]))) begin
      wake_remembered[core] = 1'b0;
    end
  endfunction

  // Take a timeout at the edge that ends this cycle
  function automatic void timeout(int unsigned core, state_e next);
    timeouts++;
    fault[core] = 1'b1;
    fault_set   = 1'b1;
    $display("idle: cycle %0d core %0d timeout in %s after %0d cycles", cycle, core,
             state[core].name(), wait_count[core]);
    enter(core, next);
  endfunction

  // Follow the clock channel of a core as the sequencer bounds it
  function automatic void step_clock(int unsigned core);
    int unsigned level;
    if (ceiling_update[core]) begin
      ceiling[core] = ceiling_next[core];
      ceiling_update[core] = 1'b0;
    end
    level = code_level(core);
    if (clkgen_req[core] && !clock_req_before[core]) begin
      clock_asked[core] = 1'b1;
      requested[core] = level;
      if (level > ceiling[core]) ceiling[core] = level;
      clock_acked[core] = 1'b0;
    end
    if (clkgen_req[core] && clkgen_ack[core] && !clock_acked[core]) begin
      clock_acked[core] = 1'b1;
      if (!clock_fault[core]) begin
        ceiling_next[core]   = requested[core];
        ceiling_update[core] = 1'b1;
      end
    end
    if (!clkgen_req[core] && clock_req_before[core] && !clock_acked[core]) clock_fault[core] = 1'b1;
    if (clkgen_ack[core] && !clock_ack_before[core] && !clkgen_req[core]) clock_fault[core] = 1'b1;
    clock_req_before[core] = clkgen_req[core];
    clock_ack_before[core] = clkgen_ack[core];
  endfunction

  // Bits of a write to the word at an address, with its strobes
  function automatic logic [31:0] write_bits(logic [15:0] addr);
    logic [31:0] mask;
    if (!(psel && penable && pready && pwrite && !pslverr && paddr == addr)) return '0;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{pstrb[b]}};
    return pwdata & mask;
  endfunction

  // Tell whether a write completes at this edge at an address with lane 0
  function automatic bit write_lane0(logic [15:0] addr);
    return psel && penable && pready && pwrite && !pslverr && paddr == addr && pstrb[0];
  endfunction

  // Expected CORE_IDLE word, sampled in this cycle
  function automatic logic [31:0] idle_word(int unsigned core);
    logic [31:0] word;
    word = '0;
    word[1:0] = state_code(state_before[core]);
    word[4] = powered_before[core];
    word[5] = wake_state(state_before[core]) ||
        (state_before[core] == ST_ACTIVE && hold_before[core]);
    word[8] = fault[core];
    word[19:16] = 4'(state_cap(core, state_before[core], hold_before[core], wake_level_before));
    return word;
  endfunction

  always @(posedge clk) begin
    logic [31:0] clear_bits;
    logic [31:0] clock_clear;
    logic [31:0] stray_clear;
    logic [31:0] word;
    logic [31:0] mask;
    bit clear;
    bit commit;
    bit closing;
    logic [NUM_OUTPUTS-1:0] outputs_now;
    bit raise;
    bit active_now;
    bit over;
    longint unsigned slot;
    int unsigned core;
    int unsigned level;

    if (!rst_n) begin
      reset_config();
      for (int c = 0; c < core_count; c++) begin
        if (warm_rst) begin
          if (!lost[c] && port_outputs(
                  c
              ) != (state_outputs(
                  state[c]
              ) & 5'b11100) && !resolve_hidden(
                  c, port_outputs(c)
              )) begin
            fail(c, $sformatf(
                 "outputs clk_en,iso,sw,save,restore = %05b in a reset of the block alone in %s",
                 port_outputs(
                     c
                 ),
                 state[c].name()
                 ));
            lost[c] = 1'b1;
          end
          warm_core(c);
        end else begin
          reset_core(c, pwr_good[c]);
        end
        clock_req_before[c] = 1'b0;
        clock_ack_before[c] = clkgen_ack[c];
      end
      since_reset = 0;
      access_before = 1'b0;
      reset_end = cycle + 1;
      for (int c = 0; c < core_count; c++) begin
        powered_count[c] = 0;
        for (int k = 0; k < 3; k++) begin
          residency[c][k] = 0;
          residency_snap[c][k] = 0;
        end
      end
    end else begin
      closing = since_reset % WINDOW_CYCLES == WINDOW_CYCLES - 1;
      commit = since_reset >= WINDOW_CYCLES - 1 + COMMIT_CYCLES &&
          (since_reset - COMMIT_CYCLES) % WINDOW_CYCLES == WINDOW_CYCLES - 1;
      slot = cycle % HISTORY;

      // Configuration written on the bus
      if (cycle >= timeout_from) timeout_cycles = timeout_next;
      if (psel && penable && pready && pwrite && !pslverr && paddr == ADDR_IDLE_TIMEOUT) begin
        timeout_next = {
          pstrb[1] ? pwdata[15:8] : 8'(timeout_next >> 8), pstrb[0] ? pwdata[7:0] : 8'(timeout_next)
        };
        timeout_from = cycle + 2;
      end

      // Check CORE_IDLE reads against the word of their first access cycle
      if (psel && penable && !access_before) access_start = cycle;
      if (psel && penable && pready && !pwrite && !pslverr && paddr >= ADDR_CORE_IDLE &&
          paddr < ADDR_CORE_IDLE + 16'(32 * NUM_CORES) && (paddr - ADDR_CORE_IDLE) % 32 == 0) begin
        core = (paddr - ADDR_CORE_IDLE) / 32;
        mask = (access_start < reset_end + 2) ? 32'h0000_0103 : 32'h000F_0133;
        if (!lost[core] && cycle - access_start < HISTORY - 1) begin
          word = word_history[core][access_start%HISTORY];
          word_checks++;
          if ((prdata & mask) != (word & mask)) begin
            fail(core, $sformatf(
                 "CORE_IDLE reads 0x%08h, expected 0x%08h (mask 0x%08h)", prdata, word, mask));
          end
        end
      end
      access_before = psel && penable && !pready;

      for (int c = 0; c < core_count; c++) begin
        clear_bits = write_bits(ADDR_IDLE_FAULT + 16'(4 * (c / 32)));
        clock_clear = write_bits(ADDR_CLK_TIMEOUT + 16'(4 * (c / 32)));
        stray_clear = write_bits(ADDR_CLK_STRAY + 16'(4 * (c / 32)));
        clear = clear_bits[c%32];
        if (clock_clear[c%32] || stray_clear[c%32]) clock_fault[c] = 1'b0;
        raise = clkgen_req[c] && !clock_req_before[c];
        step_clock(c);
        if (ceiling[c] > charged[c]) ceiling_high_cycle[c] = cycle;

        // Record output changes and count powered cycles
        outputs_now = all_outputs(c);
        for (int k = 0; k < int'(NUM_OUTPUTS); k++) begin
          if (outputs_now[k] != out_before[c][k]) begin
            out_change[c][k] = cycle;
            if (trace_mask[c]) begin
              trace_core.push_back(c);
              trace_cycle.push_back(cycle);
              trace_output.push_back(k);
              trace_value.push_back(outputs_now[k]);
            end
          end
        end
        out_before[c] = outputs_now;
        if (powered_before[c]) powered_count[c]++;
        if (closing) begin
          last_powered[c]  = powered_count[c];
          powered_count[c] = 0;
        end

        // Compare this cycle's outputs with the model state
        if (!lost[c] && port_outputs(c) != state_outputs(state[c])) begin
          if (!resolve_hidden(c, port_outputs(c))) begin
            fail(c, $sformatf(
                 "outputs clk_en,iso,sw,save,restore = %05b in %s, expected %05b",
                 port_outputs(
                     c
                 ),
                 state[c].name(),
                 state_outputs(
                     state[c]
                 )
                 ));
            lost[c] = 1'b1;
          end
        end
        if (!lost[c]) check_hidden_bound(c);

        // Expected observation word and cap of this cycle
        word_history[c][slot] = idle_word(c);
        cap_history[c][slot] = state_cap(c, state_before[c], hold_before[c], wake_level_before);

        // A clock raise must be within the idle cap of the last few cycles
        level = code_level(c);
        if (!lost[c] && raise && level > core_level[c]) begin
          cap_checks++;
          over = 1'b1;
          for (int i = 0; i < 4; i++) begin
            if (level <= cap_history[c][(cycle-i)%HISTORY]) over = 1'b0;
          end
          if (over) begin
            fail(c, $sformatf(
                 "clock raised from level %0d to %0d above the idle cap %0d",
                 core_level[c],
                 level,
                 cap_history[c][slot]
                 ));
          end
        end

        // Residency of idle.state in this cycle
        case (state_code(
            state_before[c]
        ))
          IDLE_ACTIVE: residency[c][0]++;
          IDLE_POWER_GATED: residency[c][2]++;
          default: residency[c][1]++;
        endcase

        // Wake hold from the window activity
        state_before[c] = state[c];
        hold_before[c] = hold[c];
        active_now = state[c] == ST_ACTIVE;
        if (!active_now) window_active[c] = 1'b0;
        if (!active_now) closed_active[c] = 1'b0;
        if (!active_now) hold[c] = 1'b1;
        else if (commit && closed_active[c]) hold[c] = 1'b0;
        if (closing) begin
          closed_active[c] = window_active[c];
          window_active[c] = 1'b1;
        end

        // Next state, then the fault clear unless a fault was set at this edge
        fault_set = 1'b0;
        if (!lost[c]) step_state(c, clear);
        if (clear && !fault_set) fault[c] = 1'b0;
        powered_before[c] = pwr_sw_on[c] && pwr_good[c];
      end
      wake_level_before = wake_level;
      if (write_lane0(ADDR_IDLE_WAKE)) wake_level = pwdata[3:0];

      // Snapshot of the counts of this cycle
      if (write_lane0(ADDR_TEL_CTRL) && pwdata[0]) begin
        snapshot_cycle = cycle;
        snapshots++;
        for (int c = 0; c < core_count; c++) begin
          for (int k = 0; k < 3; k++) residency_snap[c][k] = residency[c][k];
        end
      end
      since_reset++;
    end
    cycle++;
  end

  // Print how often each transition was taken
  function automatic void print_transitions(output int unsigned kinds);
    state_e from;
    state_e to;
    kinds = 0;
    for (int i = 0; i < int'(NUM_STATES); i++) begin
      for (int j = 0; j < int'(NUM_STATES); j++) begin
        if (transitions[i][j] != 0) begin
          from = state_e'(i);
          to   = state_e'(j);
          $display("idle: transition %s -> %s taken %0d times", from.name(), to.name(),
                   transitions[i][j]);
          kinds++;
        end
      end
    end
  endfunction

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
