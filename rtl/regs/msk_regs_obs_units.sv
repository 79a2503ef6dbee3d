// Pipelined observation read mux of the droop, idle, rail model and ramp units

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

  localparam int unsigned FIELD_W = 3;
  localparam int unsigned CORE_FIELDS = 2;
  localparam int unsigned RAIL_FIELDS = 5;
  localparam int unsigned GROUP_CORES = 8;
  localparam int unsigned GROUPS = NUM_CORES / GROUP_CORES;
  localparam int unsigned CORE_W = $clog2(MAX_CORES);
  localparam int unsigned RAIL_W = $clog2(MAX_RAILS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_CORES);
  localparam int unsigned GROUP_W = CORE_W - MEMBER_W;
  localparam int unsigned GROUP_SLOTS = 1 << GROUP_W;
  localparam int unsigned RAIL_SLOTS = 1 << RAIL_W;
  localparam int unsigned FIELD_SLOTS = 1 << FIELD_W;

  localparam logic [WORD_W-1:0] W_CORE_BASE = WORD_W'(ADDR_CORE_DROOP >> 2);
  localparam logic [WORD_W-1:0] W_RAIL_BASE = WORD_W'(ADDR_RAIL_VMODEL >> 2);

  // Decode the two spaces and their mapped words
  function automatic logic core_space(input logic [WORD_W-1:0] address);
    return (address[WORD_W-1:CORE_W+FIELD_W] == W_CORE_BASE[WORD_W-1:CORE_W+FIELD_W]) &&
        (32'(address[CORE_W+FIELD_W-1:FIELD_W]) < NUM_CORES) &&
        (32'(address[FIELD_W-1:0]) < CORE_FIELDS);
  endfunction

  function automatic logic rail_space(input logic [WORD_W-1:0] address);
    return (address[WORD_W-1:RAIL_W+FIELD_W] == W_RAIL_BASE[WORD_W-1:RAIL_W+FIELD_W]) &&
        (32'(address[RAIL_W+FIELD_W-1:FIELD_W]) < NUM_RAILS) &&
        (32'(address[FIELD_W-1:0]) < RAIL_FIELDS);
  endfunction

  assign lookup_hit = core_space(lookup_word) || rail_space(lookup_word);

  // Assemble the words of every core and rail
  logic [ NUM_CORES-1:0][CORE_FIELDS-1:0][APB_DATA_W-1:0] core_words;
  logic [RAIL_SLOTS-1:0][FIELD_SLOTS-1:0][APB_DATA_W-1:0] rail_words;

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
    rail_words = '0;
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

  // Stage one: one word per group of eight cores, and one rail word
  logic field;
  logic [FIELD_W-1:0] rail_field;
  logic [MEMBER_W-1:0] member;
  logic [RAIL_W-1:0] rail_index;

  assign field = word[0];
  assign rail_field = word[FIELD_W-1:0];
  assign member = word[FIELD_W+:MEMBER_W];
  assign rail_index = word[FIELD_W+:RAIL_W];

  logic stage_valid_q;
  logic stage_core_q;
  logic stage_rail_q;
  logic [GROUP_W-1:0] stage_group_q;
  logic [GROUPS-1:0][APB_DATA_W-1:0] group_word_q;
  logic [APB_DATA_W-1:0] rail_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_core_q  <= 1'b0;
      stage_rail_q  <= 1'b0;
      stage_group_q <= '0;
      group_word_q  <= '0;
      rail_word_q   <= '0;
    end else begin
      stage_valid_q <= start && (core_space(word) || rail_space(word));
      if (start) begin
        stage_core_q  <= core_space(word);
        stage_rail_q  <= rail_space(word);
        stage_group_q <= word[FIELD_W+MEMBER_W+:GROUP_W];
        for (int unsigned group = 0; group < GROUPS; group++) begin
          group_word_q[group] <= core_words[group*GROUP_CORES+32'(member)][field];
        end
        rail_word_q <= rail_words[rail_index][rail_field];
      end
    end
  end

  // Stage two: pick the group, zero when another space was read
  logic [GROUP_SLOTS-1:0][APB_DATA_W-1:0] group_view;

  always_comb begin
    group_view = '0;
    group_view[GROUPS-1:0] = group_word_q;
  end

  assign valid = stage_valid_q;
  assign rdata = ({APB_DATA_W{stage_rail_q}} & rail_word_q) |
      ({APB_DATA_W{stage_core_q}} & group_view[stage_group_q]);

endmodule
