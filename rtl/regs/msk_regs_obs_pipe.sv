// Pipelined observation read mux

module msk_regs_obs_pipe
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned CORE_FIELDS = 8,
    parameter int unsigned RAIL_FIELDS = 8,
    parameter logic [APB_ADDR_W-1:0] CORE_BASE = '0,
    parameter logic [APB_ADDR_W-1:0] RAIL_BASE = '0,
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

    // Words of every core and rail
    input logic [NUM_CORES-1:0][CORE_FIELDS-1:0][APB_DATA_W-1:0] core_words,
    input logic [NUM_RAILS-1:0][RAIL_FIELDS-1:0][APB_DATA_W-1:0] rail_words
);

  localparam int unsigned FIELD_W = 3;
  localparam int unsigned CORE_FIELD_W = (CORE_FIELDS > 1) ? $clog2(CORE_FIELDS) : 1;
  localparam int unsigned RAIL_FIELD_W = (RAIL_FIELDS > 1) ? $clog2(RAIL_FIELDS) : 1;
  localparam int unsigned CORE_FIELD_SLOTS = 1 << CORE_FIELD_W;
  localparam int unsigned RAIL_FIELD_SLOTS = 1 << RAIL_FIELD_W;
  localparam int unsigned GROUP_CORES = 8;
  localparam int unsigned GROUPS = NUM_CORES / GROUP_CORES;
  localparam int unsigned CORE_W = $clog2(MAX_CORES);
  localparam int unsigned RAIL_W = $clog2(MAX_RAILS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_CORES);
  localparam int unsigned GROUP_W = CORE_W - MEMBER_W;
  localparam int unsigned GROUP_SLOTS = 1 << GROUP_W;
  localparam int unsigned RAIL_SLOTS = 1 << RAIL_W;

  localparam logic [WORD_W-1:0] W_CORE_BASE = WORD_W'(CORE_BASE >> 2);
  localparam logic [WORD_W-1:0] W_RAIL_BASE = WORD_W'(RAIL_BASE >> 2);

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

  // Pad the words to whole index ranges
  logic [ NUM_CORES-1:0][CORE_FIELD_SLOTS-1:0][APB_DATA_W-1:0] core_slots;
  logic [RAIL_SLOTS-1:0][RAIL_FIELD_SLOTS-1:0][APB_DATA_W-1:0] rail_slots;

  always_comb begin
    rail_slots = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_slots[core] = '0;
      for (int unsigned field = 0; field < CORE_FIELDS; field++) begin
        core_slots[core][field] = core_words[core][field];
      end
    end
    for (int unsigned rail = 0; rail < NUM_RAILS; rail++) begin
      for (int unsigned field = 0; field < RAIL_FIELDS; field++) begin
        rail_slots[rail][field] = rail_words[rail][field];
      end
    end
  end

  // Stage one: one word per group of eight cores, and one rail word
  logic [CORE_FIELD_W-1:0] core_field;
  logic [RAIL_FIELD_W-1:0] rail_field;
  logic [MEMBER_W-1:0] member;
  logic [RAIL_W-1:0] rail_index;

  assign core_field = word[CORE_FIELD_W-1:0];
  assign rail_field = word[RAIL_FIELD_W-1:0];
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
          group_word_q[group] <= core_slots[group*GROUP_CORES+32'(member)][core_field];
        end
        rail_word_q <= rail_slots[rail_index][rail_field];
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
