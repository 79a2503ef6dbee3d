// Power switch and retention models

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Idle-state models shared by the device models, checker and tests
package msk_tb_idle_pkg;

  // WAKE_CLOCK stands for RAMP_CLOCK and the CLOCK_WAIT that follows it,
  // because their grant cannot be seen at the ports.
  typedef enum int {
    ST_ACTIVE,
    ST_CLOCK_GATED,
    ST_ISO_ON,
    ST_SAVE,
    ST_SAVE_RELEASE,
    ST_SWITCH_OFF,
    ST_POWER_GATED,
    ST_RAMP_POWER,
    ST_SWITCH_ON,
    ST_RESTORE,
    ST_RESTORE_RELEASE,
    ST_WAKE_CLOCK,
    ST_CLOCK_WAIT,
    ST_FAULT_ENTRY,
    ST_FAULT_WAKE
  } state_e;
  localparam int unsigned NUM_STATES = 15;

  // Output signals whose changes are recorded
  typedef enum int {
    OUT_CLK_EN,
    OUT_ISO,
    OUT_SWITCH,
    OUT_SAVE,
    OUT_RESTORE,
    OUT_POWER_GOOD
  } output_e;
  localparam int unsigned NUM_OUTPUTS = 6;

  // Answer edges of a core's switch and retention devices
  typedef enum int {
    SAVE_RISE,
    SAVE_FALL,
    RESTORE_RISE,
    RESTORE_FALL,
    POWER_ON,
    POWER_OFF
  } edge_e;
  localparam int unsigned NUM_EDGES = 6;

endpackage

module msk_tb_idle_dev
  import msk_pkg::*;
  import msk_tb_pkg::*;
  import msk_tb_idle_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic [NUM_CORES-1:0] pwr_sw_on,
    input logic [NUM_CORES-1:0] ret_save,
    input logic [NUM_CORES-1:0] ret_restore,
    output logic [NUM_CORES-1:0] pwr_good,
    output logic [NUM_CORES-1:0] ret_save_ack,
    output logic [NUM_CORES-1:0] ret_restore_ack
);

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;

  // Answer delay of every edge in normal mode, in cycles
  localparam int unsigned IDLE_DEV_LATENCY = 4;

  // Settings, changed by the tests
  dev_mode_e mode[NUM_CORES][NUM_EDGES];
  int unsigned latency[NUM_CORES][NUM_EDGES];
  int unsigned late_latency;

  // Device state, never reset with the block
  localparam int unsigned CHANNEL_SWITCH = 0;
  localparam int unsigned CHANNEL_SAVE = 1;
  localparam int unsigned CHANNEL_RESTORE = 2;
  bit seen[NUM_CORES][3];
  int unsigned count[NUM_CORES][3];
  int unsigned late_count[NUM_CORES][3];
  bit late_level[NUM_CORES][3];
  bit state_saved[NUM_CORES];
  longint unsigned saves[NUM_CORES];
  longint unsigned restores[NUM_CORES];
  longint unsigned power_offs[NUM_CORES];
  longint unsigned power_ons[NUM_CORES];
  longint unsigned losses;

  initial begin
    pwr_good = '1;
    ret_save_ack = '0;
    ret_restore_ack = '0;
    late_latency = LATE_ACK_DELAY;
    losses = 0;
    for (int c = 0; c < core_count; c++) begin
      seen[c][CHANNEL_SWITCH] = 1'b1;
      seen[c][CHANNEL_SAVE] = 1'b0;
      seen[c][CHANNEL_RESTORE] = 1'b0;
      for (int k = 0; k < 3; k++) begin
        count[c][k] = 0;
        late_count[c][k] = 0;
        late_level[c][k] = 1'b0;
      end
      state_saved[c] = 1'b0;
      saves[c] = 0;
      restores[c] = 0;
      power_offs[c] = 0;
      power_ons[c] = 0;
      set_normal(c);
    end
  end

  // Put every answer of a core back to normal
  function automatic void set_normal(int unsigned core);
    for (int k = 0; k < int'(NUM_EDGES); k++) begin
      mode[core][k] = DEV_NORMAL;
      latency[core][k] = IDLE_DEV_LATENCY;
    end
  endfunction

  // Start a core's domain powered or gated, as a power-up outside the block leaves it
  function automatic void force_domain(int unsigned core, bit on);
    pwr_good[core] = on;
    seen[core][CHANNEL_SWITCH] = on;
    count[core][CHANNEL_SWITCH] = 0;
    late_count[core][CHANNEL_SWITCH] = 0;
    state_saved[core] = !on;
  endfunction

  // Hold an acknowledge at a level until its request next changes
  function automatic void force_ack(int unsigned core, bit restore, bit level);
    if (restore) begin
      ret_restore_ack[core] = level;
      count[core][CHANNEL_RESTORE] = 0;
      late_count[core][CHANNEL_RESTORE] = 0;
    end else begin
      ret_save_ack[core] = level;
      count[core][CHANNEL_SAVE] = 0;
      late_count[core][CHANNEL_SAVE] = 0;
    end
  endfunction

  always @(negedge clk) begin
    for (int c = 0; c < core_count; c++) step_core(c);
  end

  // Follow one request level and move the answer to it after the delay of the edge
  function automatic bit follow(int unsigned core, int unsigned channel, int unsigned rise,
                                int unsigned fall, bit request, bit answer);
    int unsigned direction;
    direction = request ? rise : fall;

    // A late answer is given for the level the request had, even if it has changed since
    if (late_count[core][channel] != 0) begin
      late_count[core][channel]--;
      if (late_count[core][channel] == 0) begin
        count[core][channel] = latency[core][late_level[core][channel]?fall : rise];
        return late_level[core][channel];
      end
    end

    if (request != seen[core][channel]) begin
      seen[core][channel] = request;
      if (mode[core][direction] == DEV_LATE_ACK) begin
        late_count[core][channel] = late_latency;
        late_level[core][channel] = request;
        count[core][channel] = 0;
      end else begin
        count[core][channel] = latency[core][direction];
      end
      return answer;
    end
    if (late_count[core][channel] != 0) return answer;
    if (answer == request || count[core][channel] == 0) return answer;
    if (mode[core][direction] == DEV_NEVER_ACK) return answer;
    if (count[core][channel] > 1) begin
      count[core][channel]--;
      return answer;
    end
    count[core][channel] = 0;
    return request;
  endfunction

  // Run one cycle of a core's switch and retention
  function automatic void step_core(int unsigned core);
    bit next;

    // Power switch and power good
    next = follow(core, CHANNEL_SWITCH, POWER_ON, POWER_OFF, pwr_sw_on[core], pwr_good[core]);
    if (next && !pwr_good[core]) power_ons[core]++;
    if (!next && pwr_good[core]) begin
      power_offs[core]++;
      if (!state_saved[core]) losses++;
    end
    pwr_good[core] = next;

    // Retention save, taken only from a powered domain
    next = follow(core, CHANNEL_SAVE, SAVE_RISE, SAVE_FALL, ret_save[core], ret_save_ack[core]);
    if (next && !ret_save_ack[core] && pwr_good[core]) begin
      state_saved[core] = 1'b1;
      saves[core]++;
    end
    ret_save_ack[core] = next;

    // Retention restore, which uses up the saved state
    next = follow(core, CHANNEL_RESTORE, RESTORE_RISE, RESTORE_FALL, ret_restore[core],
                  ret_restore_ack[core]);
    if (next && !ret_restore_ack[core] && pwr_good[core] && state_saved[core]) begin
      state_saved[core] = 1'b0;
      restores[core]++;
    end
    ret_restore_ack[core] = next;
  endfunction

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
