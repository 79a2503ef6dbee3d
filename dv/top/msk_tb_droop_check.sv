// Droop response checker

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_droop_check
  import msk_pkg::*;
  import msk_tb_pkg::*;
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
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [NUM_CORES*DROOP_W-1:0] droop_code,
    input logic [NUM_CORES-1:0] clk_stretch,
    input logic [NUM_CORES-1:0] issue_throttle,
    input logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code,
    input logic [NUM_CORES-1:0] clkgen_req,
    input logic [NUM_CORES-1:0] clkgen_ack
);

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;

  localparam logic [15:0] ADDR_STRETCH = 16'h0A40;
  localparam logic [15:0] ADDR_THROTTLE = 16'h0A44;
  localparam logic [15:0] ADDR_PERSIST = 16'h0A48;
  localparam logic [15:0] ADDR_RELEASE = 16'h0A4C;
  localparam logic [15:0] ADDR_STATUS = 16'h0078;

  typedef enum int {
    REQ_NONE,
    REQ_WAITING,
    REQ_MAYBE
  } request_e;

  // Settings, changed by the tests
  int unsigned grant_min;
  int unsigned grant_limit;
  bit verbose;

  // Configuration as the block holds it, rebuilt from the bus
  int unsigned stretch_threshold;
  int unsigned stretch_release;
  int unsigned throttle_threshold;
  int unsigned throttle_release;
  int unsigned persist_cycles;
  int unsigned release_cycles;

  // Model state per core, as it stands in the present cycle
  int unsigned code[NUM_CORES];
  bit stretch[NUM_CORES];
  bit throttle[NUM_CORES];
  int unsigned quiet_count[NUM_CORES];
  int unsigned persist_count[NUM_CORES];
  int unsigned cap[NUM_CORES];
  int unsigned escalations[NUM_CORES];
  bit escalated[NUM_CORES];
  request_e request[NUM_CORES];
  bit request_throttle[NUM_CORES];
  longint unsigned request_from[NUM_CORES];
  bit request_late[NUM_CORES];
  bit request_sure[NUM_CORES];
  bit may_fall[NUM_CORES];
  longint unsigned throttle_fall_cycle[NUM_CORES];
  longint unsigned quiet_from[NUM_CORES];
  bit quiet_run_request[NUM_CORES];
  int unsigned port_before[NUM_CORES];
  bit status_bit[NUM_CORES];
  bit status_pulse[NUM_CORES];
  int unsigned level[NUM_CORES];
  bit ack_taken[NUM_CORES];
  bit stretch_before[NUM_CORES];

  // Effects still to be seen at the outputs: cause cycle and value
  bit stretch_pending[NUM_CORES];
  longint unsigned stretch_cause[NUM_CORES];
  bit stretch_value[NUM_CORES];
  bit throttle_pending[NUM_CORES];
  longint unsigned throttle_cause[NUM_CORES];

  // Escalations seen by the model, for the tests
  longint unsigned escalation_cycle[$];
  int unsigned escalation_core[$];
  int unsigned escalation_cap[$];

  // Tallies
  longint unsigned cycle;
  longint unsigned stretch_rises;
  longint unsigned stretch_falls;
  longint unsigned throttle_rises;
  longint unsigned throttle_falls;
  longint unsigned loose_falls;
  longint unsigned stretch_crossings;
  longint unsigned throttle_crossings;
  longint unsigned release_requests;
  int unsigned worst_stretch_latency;
  longint unsigned missed_changes;
  int unsigned worst_throttle_latency;
  int release_wait_min;
  int release_wait_max;
  int unsigned mismatches;

  initial begin
    cycle = 0;
    grant_min = 4;
    grant_limit = 73;
    verbose = 1'b0;
    set_reset_config();
    for (int c = 0; c < core_count; c++) begin
      reset_core(c);
      level[c] = TOP_LEVEL;
      ack_taken[c] = 1'b0;
      port_before[c] = 0;
      status_bit[c] = 1'b0;
    end
    clear_tallies();
  end

  // Reset values of the droop registers
  function automatic void set_reset_config();
    stretch_threshold = 15;
    stretch_release = 15;
    throttle_threshold = 15;
    throttle_release = 15;
    persist_cycles = 16'hFFFF;
    release_cycles = 16'hFFFF;
  endfunction

  // Reset state of one core
  function automatic void reset_core(int unsigned core);
    code[core] = 0;
    stretch[core] = 1'b0;
    throttle[core] = 1'b0;
    quiet_count[core] = 0;
    persist_count[core] = 0;
    cap[core] = 15;
    escalations[core] = 0;
    escalated[core] = 1'b0;
    request[core] = REQ_NONE;
    request_throttle[core] = 1'b0;
    request_from[core] = 0;
    request_late[core] = 1'b0;
    request_sure[core] = 1'b0;
    may_fall[core] = 1'b0;
    throttle_fall_cycle[core] = 0;
    quiet_from[core] = 0;
    quiet_run_request[core] = 1'b0;
    stretch_pending[core] = 1'b0;
    throttle_pending[core] = 1'b0;
    stretch_before[core] = 1'b0;
  endfunction

  // Start every tally from zero
  function automatic void clear_tallies();
    stretch_rises = 0;
    stretch_falls = 0;
    throttle_rises = 0;
    throttle_falls = 0;
    loose_falls = 0;
    stretch_crossings = 0;
    throttle_crossings = 0;
    release_requests = 0;
    worst_stretch_latency = 0;
    missed_changes = 0;
    worst_throttle_latency = 0;
    release_wait_min = 1 << 30;
    release_wait_max = -1;
    mismatches = 0;
    escalation_cycle.delete();
    escalation_core.delete();
    escalation_cap.delete();
  endfunction

  // Take a cap that a test has read back after a release step
  function automatic void note_cap(int unsigned core, int unsigned value);
    cap[core] = value;
  endfunction

  // Print the tallies
  function automatic void report(string what);
    $display("droop: %s: %0d stretch rises and %0d releases, %0d throttle rises and %0d releases",
             what, stretch_rises, stretch_falls, throttle_rises, throttle_falls);
    $display(
        "droop: %s: %0d stretch and %0d throttle threshold crossings at the port, %0d release requests",
        what, stretch_crossings, throttle_crossings, release_requests);
    $display(
        "droop: %s: worst latency from the port %0d cycles to stretch, %0d to throttle, %0d mismatching cycles",
        what, worst_stretch_latency, worst_throttle_latency, mismatches);
    if (missed_changes != 0) begin
      $display("droop: %s: %0d output changes not seen two cycles after their cause", what,
               missed_changes);
    end
    if (release_wait_max >= 0) begin
      $display("droop: %s: throttle release requests granted %0d to %0d cycles after they rose",
               what, release_wait_min, release_wait_max);
    end
    if (loose_falls != 0) begin
      $display("droop: %s: %0d throttle releases of escalated cores checked for quiet cycles only",
               what, loose_falls);
    end
  endfunction

  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= 20) report_error($sformatf("droop check: cycle %0d: %s", cycle, text));
  endfunction

  // Step the model on the values the block samples at this edge
  always @(posedge clk) begin
    int unsigned port;
    bit stretch_set;
    bit throttle_set;
    bit quiet;
    bit stretch_next;
    bit throttle_next;
    int unsigned quiet_next;
    int unsigned persist_next;
    int unsigned cap_next;
    int unsigned lowest;
    int acked;

    if (!rst_n) begin
      for (int c = 0; c < core_count; c++) begin
        bit kept;
        int unsigned cap_kept;

        // A reset of the block alone keeps throttle and the cap, a power-on reset clears them
        kept = warm_rst && throttle[c];
        cap_kept = warm_rst ? cap[c] : 15;
        if (clk_stretch[c] || issue_throttle[c] != kept) begin
          mismatch($sformatf(
                   "core %0d stretch %0b throttle %0b during reset, expected throttle %0b",
                   c,
                   clk_stretch[c],
                   issue_throttle[c],
                   kept
                   ));
        end
        reset_core(c);
        throttle[c] = kept;

        // A kept cap is raised by grants that the ports do not show, as after an escalation
        cap[c] = cap_kept;
        escalated[c] = cap_kept != 15;
        port_before[c] = droop_code[c*DROOP_W+:DROOP_W];
        status_bit[c] = 1'b0;
        level[c] = TOP_LEVEL;
        ack_taken[c] = 1'b0;
      end
      set_reset_config();
    end else begin
      lowest = (stretch_threshold < throttle_threshold) ? stretch_threshold : throttle_threshold;
      for (int c = 0; c < core_count; c++) begin
        port = droop_code[c*DROOP_W+:DROOP_W];
        status_pulse[c] = stretch[c] && !stretch_before[c];
        stretch_before[c] = stretch[c];

        // Count threshold crossings at the port
        if (port >= lowest && port_before[c] < lowest) stretch_crossings++;
        if (port >= throttle_threshold && port_before[c] < throttle_threshold) throttle_crossings++;
        port_before[c] = port;

        // Settle a grant that may have landed in the cycle before
        if (may_fall[c] && !issue_throttle[c]) begin
          if (request[c] == REQ_WAITING && request_sure[c] && !escalated[c] &&
              cycle - 1 - request_from[c] < grant_min) begin
            mismatch($sformatf(
                     "core %0d throttle released %0d cycles after its request, before a grant can come",
                     c,
                     cycle - request_from[c]
                     ));
          end
          throttle[c] = 1'b0;
          throttle_fall_cycle[c] = cycle;
          quiet_count[c] = 0;
          request[c] = REQ_NONE;
          if (escalated[c]) begin
            loose_falls++;
          end else begin
            throttle_falls++;
            if (quiet_run_request[c] && request_sure[c]) begin
              int wait_cycles;
              wait_cycles = int'(cycle - 1 - request_from[c]);
              if (wait_cycles < release_wait_min) release_wait_min = wait_cycles;
              if (wait_cycles > release_wait_max) release_wait_max = wait_cycles;
            end
          end
          if (verbose) $display("droop: cycle %0d core %0d throttle released", cycle, c);
        end else if (issue_throttle[c] != throttle[c]) begin
          mismatch($sformatf(
                   "core %0d issue_throttle %0b, expected %0b (code %0d, thresholds %0d/%0d, request %s)",
                   c,
                   issue_throttle[c],
                   throttle[c],
                   code[c],
                   throttle_threshold,
                   throttle_release,
                   request[c].name()
                   ));
        end
        may_fall[c] = 1'b0;

        // Compare stretch with the model
        if (clk_stretch[c] != stretch[c]) begin
          mismatch($sformatf(
                   "core %0d clk_stretch %0b, expected %0b (code %0d, thresholds %0d/%0d)",
                   c,
                   clk_stretch[c],
                   stretch[c],
                   code[c],
                   stretch_threshold,
                   stretch_release
                   ));
        end

        // Time each change from the port code that caused it
        if (stretch_pending[c] && clk_stretch[c] == stretch_value[c]) begin
          if (cycle - stretch_cause[c] > worst_stretch_latency) begin
            worst_stretch_latency = cycle - stretch_cause[c];
          end
          stretch_pending[c] = 1'b0;
        end
        if (throttle_pending[c] && issue_throttle[c]) begin
          if (cycle - throttle_cause[c] > worst_throttle_latency) begin
            worst_throttle_latency = cycle - throttle_cause[c];
          end
          throttle_pending[c] = 1'b0;
        end

        // Compute this cycle
        stretch_set = code[c] >= stretch_threshold || code[c] >= throttle_threshold;
        stretch_next = stretch_set || (stretch[c] && code[c] >= stretch_release);
        throttle_set = code[c] >= throttle_threshold;
        throttle_next = throttle[c] || throttle_set;
        quiet = code[c] < stretch_threshold && code[c] < stretch_release &&
            code[c] < throttle_threshold && code[c] < throttle_release;

        // Follow the quiet run
        if (!quiet) begin
          quiet_from[c] = cycle + 1;
          quiet_run_request[c] = 1'b0;
        end

        // A waiting request may be granted in this cycle
        if (request[c] != REQ_NONE && request_from[c] <= cycle) begin
          if (!quiet) begin
            request[c] = REQ_MAYBE;
          end else if (request_throttle[c] && throttle[c]) begin
            may_fall[c] = 1'b1;
          end else if (escalated[c] && throttle[c]) begin
            may_fall[c] = 1'b1;
          end
          if (request[c] == REQ_WAITING && request_sure[c] && request_throttle[c] && !escalated[c] &&
              !request_late[c] && cycle - request_from[c] > grant_limit) begin
            request_late[c] = 1'b1;
            mismatch($sformatf(
                     "core %0d throttle release request waits more than %0d cycles for its grant",
                     c,
                     grant_limit
                     ));
          end
        end else if (escalated[c] && throttle[c] && quiet) begin
          may_fall[c] = 1'b1;
        end

        // Raise a release step
        if (quiet && quiet_count[c] >= release_cycles && request[c] != REQ_WAITING &&
            (throttle[c] || cap[c] < 15)) begin
          request_sure[c] = (request[c] == REQ_NONE);
          request[c] = REQ_WAITING;
          request_throttle[c] = throttle[c];
          request_from[c] = cycle + 1;
          request_late[c] = 1'b0;
          quiet_run_request[c] = 1'b1;
          if (!escalated[c]) release_requests++;
        end

        // Count quiet cycles
        if (!quiet) quiet_next = 0;
        else if (quiet_count[c] < release_cycles) quiet_next = quiet_count[c] + 1;
        else quiet_next = quiet_count[c];

        // Count stretch cycles and escalate
        cap_next = cap[c];
        if (!stretch[c]) begin
          persist_next = 0;
        end else if (persist_count[c] >= persist_cycles) begin
          persist_next = 0;
          cap_next = ((cap[c] < level[c]) ? cap[c] : level[c]);
          cap_next = (cap_next > 0) ? cap_next - 1 : 0;
          if (escalations[c] < 255) escalations[c]++;
          escalated[c] = 1'b1;
          escalation_cycle.push_back(cycle);
          escalation_core.push_back(c);
          escalation_cap.push_back(cap_next);
          if (verbose)
            $display("droop: cycle %0d core %0d escalation to cap %0d", cycle, c, cap_next);
        end else begin
          persist_next = persist_count[c] + 1;
        end

        // Note the changes the outputs must show two cycles after the port
        if (stretch_pending[c] && cycle > stretch_cause[c] + 2) begin
          missed_changes++;
          stretch_pending[c] = 1'b0;
        end
        if (throttle_pending[c] && cycle > throttle_cause[c] + 2) begin
          missed_changes++;
          throttle_pending[c] = 1'b0;
        end
        if (stretch_next != stretch[c]) begin
          stretch_pending[c] = 1'b1;
          stretch_cause[c]   = cycle - 1;
          stretch_value[c]   = stretch_next;
          if (stretch_next) begin
            stretch_rises++;
          end else begin
            stretch_falls++;
          end
        end
        if (throttle_next && !throttle[c]) begin
          throttle_pending[c] = 1'b1;
          throttle_cause[c]   = cycle - 1;
          throttle_rises++;
        end

        // Move to the next cycle
        code[c] = port;
        stretch[c] = stretch_next;
        throttle[c] = throttle_next;
        quiet_count[c] = quiet_next;
        persist_count[c] = persist_next;
        cap[c] = cap_next;
      end

      // Follow the acknowledged level of each core, as the sequencer keeps it
      for (int c = 0; c < core_count; c++) begin
        if (clkgen_req[c] && clkgen_ack[c] && !ack_taken[c]) begin
          acked = clk_code_level(clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]);
          if (acked >= 0) level[c] = acked;
        end
        ack_taken[c] = clkgen_req[c] && (ack_taken[c] || clkgen_ack[c]);
      end

      // Take register writes that complete at this edge
      if (psel && penable && pready && pwrite && !pslverr) take_write();

      // A status set wins over a clear in the same cycle
      for (int c = 0; c < core_count; c++) if (status_pulse[c]) status_bit[c] = 1'b1;
    end
    cycle++;
  end

  // Apply one accepted register write to the configuration copy
  function automatic void take_write();
    case (paddr)
      ADDR_STRETCH: begin
        if (pstrb[0]) stretch_threshold = pwdata[3:0];
        if (pstrb[1]) stretch_release = pwdata[11:8];
      end
      ADDR_THROTTLE: begin
        if (pstrb[0]) throttle_threshold = pwdata[3:0];
        if (pstrb[1]) throttle_release = pwdata[11:8];
      end
      ADDR_PERSIST: begin
        if (pstrb[0]) persist_cycles[7:0] = pwdata[7:0];
        if (pstrb[1]) persist_cycles[15:8] = pwdata[15:8];
      end
      ADDR_RELEASE: begin
        if (pstrb[0]) release_cycles[7:0] = pwdata[7:0];
        if (pstrb[1]) release_cycles[15:8] = pwdata[15:8];
      end
      default: begin
        for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
          if (paddr == ADDR_STATUS + 16'(4 * w)) begin
            for (int i = 0; i < 32 && 32 * w + i < NUM_CORES; i++) begin
              if (pstrb[i/8] && pwdata[i]) status_bit[32*w+i] = 1'b0;
            end
          end
        end
      end
    endcase
  endfunction

  // Expected DROOP_STATUS word
  function automatic logic [31:0] status_word(int unsigned word);
    logic [31:0] value;
    value = '0;
    for (int i = 0; i < 32 && 32 * word + i < NUM_CORES; i++) value[i] = status_bit[32*word+i];
    return value;
  endfunction

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
