// Observation words of the droop, idle, rail model and ramp units

module msk_regs_obs_units
  import msk_pkg::*;
  import msk_regmap_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned WORD_W = APB_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,

    // Setup-cycle lookup
    input logic [WORD_W-1:0] lookup_word,
    output logic lookup_hit,

    // Read pipeline
    input logic start,
    input logic [WORD_W-1:0] word,
    output logic valid,
    output logic [APB_DATA_W-1:0] rdata,

    input logic [NUM_CORES-1:0] idle_fault,

    msk_railstate_if.consumer rail,
    msk_droop_if.consumer droop,
    msk_cap_if.consumer droop_cap,
    msk_cap_if.consumer idle_cap,
    msk_idle_if.consumer idle,
    msk_rampstat_if.consumer ramp
);

  localparam int unsigned CORE_FIELDS = 2;
  localparam int unsigned RAIL_FIELDS = 5;

  // Assemble the words of every core and rail
  logic [NUM_CORES-1:0][CORE_FIELDS-1:0][APB_DATA_W-1:0] core_words;
  logic [NUM_RAILS-1:0][RAIL_FIELDS-1:0][APB_DATA_W-1:0] rail_words;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_words[core][0] = APB_DATA_W'({
        droop.escalations[core],
        droop.active[core],
        droop.hold[core],
        droop.throttle[core],
        droop.stretch[core],
        droop_cap.cap[core]
      });
      core_words[core][1] = APB_DATA_W'({
        idle_cap.cap[core],
        3'b0,
        ramp.hold[core],
        3'b0,
        idle_fault[core],
        2'b0,
        idle.waking[core],
        idle.powered[core],
        2'b0,
        idle.state[core]
      });
    end
    for (int unsigned index = 0; index < NUM_RAILS; index++) begin
      rail_words[index][0] = APB_DATA_W'(rail.voltage[index]);
      rail_words[index][1] = APB_DATA_W'($signed(rail.droop[index]));
      rail_words[index][2] = APB_DATA_W'($signed(rail.margin[index]));
      rail_words[index][3] = {
        ramp.longest_wait[index], 4'b0, ramp.active[index], 3'b0, ramp.waiting[index]
      };
      rail_words[index][4] = APB_DATA_W'(ramp.tokens[index]);
    end
  end

  // Read pipeline
  msk_regs_obs_pipe #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .CORE_FIELDS(CORE_FIELDS),
      .RAIL_FIELDS(RAIL_FIELDS),
      .CORE_BASE(ADDR_CORE_DROOP),
      .RAIL_BASE(ADDR_RAIL_VMODEL),
      .WORD_W(WORD_W)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_word(lookup_word),
      .lookup_hit(lookup_hit),
      .start(start),
      .word(word),
      .valid(valid),
      .rdata(rdata),
      .core_words(core_words),
      .rail_words(rail_words)
  );

endmodule
