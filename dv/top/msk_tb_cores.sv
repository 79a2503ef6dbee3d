// Core activity models

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_cores
  import msk_pkg::*;
  import msk_tb_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_EVENTS = 16
) (
    input logic clk,
    input level_t [NUM_CORES-1:0] level,
    input logic [NUM_CORES-1:0] clk_enable,
    input logic [NUM_CORES-1:0] issue_throttle,
    input logic [NUM_CORES-1:0] clk_stretch,
    output logic [NUM_CORES*NUM_EVENTS*ACT_W-1:0] core_activity
);

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;
  int unsigned event_count = NUM_EVENTS;

  // Workload of each core, changed by the tests
  int unsigned profile_q16[NUM_CORES][NUM_EVENTS];
  int unsigned busy_q8[NUM_CORES];
  int unsigned quiet_q8[NUM_CORES];
  int unsigned phase_length[NUM_CORES];

  // Clock and event phase accumulators
  int unsigned clock_frac[NUM_CORES];
  int unsigned event_frac[NUM_CORES][NUM_EVENTS];
  int unsigned phase_count[NUM_CORES];
  bit phase_busy[NUM_CORES];
  int unsigned clocks[NUM_CORES];

  initial begin
    core_activity = '0;
    for (int c = 0; c < core_count; c++) begin
      busy_q8[c] = 128;
      quiet_q8[c] = 128;
      phase_length[c] = 0;
      clock_frac[c] = 0;
      phase_count[c] = 0;
      phase_busy[c] = 1'b1;
      for (int e = 0; e < event_count; e++) begin
        profile_q16[c][e] = default_profile(e);
        event_frac[c][e]  = (c * 7919 + e * 104729) & 16'hFFFF;
      end
    end
  end

  // Give each event a fixed share of the core clocks at full load
  function automatic int unsigned default_profile(int unsigned event_index);
    return 16'h2000 + ((event_index * 16'h1357) & 16'h7FFF);
  endfunction

  // Set a core's load, both phases in 1/256 of its profile
  function automatic void set_load(int unsigned core, int unsigned busy, int unsigned quiet,
                                   int unsigned length);
    busy_q8[core] = busy;
    quiet_q8[core] = quiet;
    phase_length[core] = length;
    phase_count[core] = 0;
    phase_busy[core] = 1'b1;
  endfunction

  // Scramble the event mix of a core
  function automatic void randomize_profile(int unsigned core);
    for (int e = 0; e < event_count; e++) profile_q16[core][e] = $urandom_range(16'hE000, 16'h0400);
  endfunction

  always @(negedge clk) begin
    for (int c = 0; c < core_count; c++) step_core(c);
  end

  // Produce one cycle of activity samples for one core
  function automatic void step_core(int unsigned core);
    int unsigned freq;
    int unsigned load;
    longint unsigned rate;
    int unsigned fired;

    // Advance the workload phase
    if (phase_length[core] != 0) begin
      phase_count[core]++;
      if (phase_count[core] >= phase_length[core]) begin
        phase_count[core] = 0;
        phase_busy[core]  = !phase_busy[core];
      end
    end
    load = phase_busy[core] ? busy_q8[core] : quiet_q8[core];

    // Count the core clocks of this PMU cycle
    freq = level_freq_q12(level[core]);
    if (clk_stretch[core]) freq = freq * 3 / 4;
    if (!clk_enable[core]) freq = 0;
    clock_frac[core] += freq;
    clocks[core] = clock_frac[core] >> FREQ_FRAC;
    clock_frac[core] &= (1 << FREQ_FRAC) - 1;

    // Fire each event on its share of those clocks
    for (int e = 0; e < event_count; e++) begin
      rate = (longint'(profile_q16[core][e]) * load) >> 8;
      if (issue_throttle[core]) rate = rate / 2;
      if (rate > 16'hFFFF) rate = 16'hFFFF;
      event_frac[core][e] += int'(rate) * clocks[core];
      fired = event_frac[core][e] >> 16;
      event_frac[core][e] &= 16'hFFFF;
      if (fired > clocks[core]) fired = clocks[core];
      core_activity[(core*NUM_EVENTS+e)*ACT_W+:ACT_W] = ACT_W'(fired);
    end
  endfunction

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
