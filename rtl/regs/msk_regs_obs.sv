// Pipelined observation read mux

module msk_regs_obs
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

    msk_est_if.consumer est,
    msk_temp_if.consumer temp,
    msk_budget_if.monitor budget,
    msk_target_if.consumer target,
    msk_opstate_if.consumer opstate
);

  localparam int unsigned FIELD_W = 3;
  localparam int unsigned FIELDS = 1 << FIELD_W;
  localparam int unsigned GROUP_CORES = 8;
  localparam int unsigned GROUPS = NUM_CORES / GROUP_CORES;
  localparam int unsigned CORE_W = $clog2(MAX_CORES);
  localparam int unsigned RAIL_W = $clog2(MAX_RAILS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_CORES);
  localparam int unsigned GROUP_W = CORE_W - MEMBER_W;
  localparam int unsigned GROUP_SLOTS = 1 << GROUP_W;

  localparam logic [WORD_W-1:0] W_CORE_BASE = WORD_W'(ADDR_CORE_POWER >> 2);
  localparam logic [WORD_W-1:0] W_RAIL_BASE = WORD_W'(ADDR_RAIL_POWER >> 2);

  // Decode the two spaces, the field bits take no part
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic core_space(input logic [WORD_W-1:0] address);
    return (address[WORD_W-1:CORE_W+FIELD_W] == W_CORE_BASE[WORD_W-1:CORE_W+FIELD_W]) &&
        (32'(address[CORE_W+FIELD_W-1:FIELD_W]) < NUM_CORES);
  endfunction

  function automatic logic rail_space(input logic [WORD_W-1:0] address);
    return (address[WORD_W-1:RAIL_W+FIELD_W] == W_RAIL_BASE[WORD_W-1:RAIL_W+FIELD_W]) &&
        (32'(address[RAIL_W+FIELD_W-1:FIELD_W]) < NUM_RAILS);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign lookup_hit = core_space(lookup_word) || rail_space(lookup_word);

  // Assemble the words of every core and rail
  logic [NUM_CORES-1:0][FIELDS-1:0][APB_DATA_W-1:0] core_words;
  logic [NUM_RAILS-1:0][FIELDS-1:0][APB_DATA_W-1:0] rail_words;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_words[core][0] = APB_DATA_W'(est.power[core]);
      core_words[core][1] = APB_DATA_W'(est.current[core]);
      core_words[core][2] = APB_DATA_W'(est.activity[core]);
      core_words[core][3] = APB_DATA_W'(est.leakage[core]);
      core_words[core][4] = APB_DATA_W'({temp.trip[core], 6'b0, temp.temp[core]});
      core_words[core][5] = APB_DATA_W'({
        opstate.core_fault[core],
        3'b0,
        est.gated[core],
        est.level[core],
        1'b0,
        target.reason[core],
        target.level[core],
        opstate.committed[core],
        opstate.ceiling[core],
        opstate.level[core]
      });
      core_words[core][6] = APB_DATA_W'(target.budget[core]);
      core_words[core][7] = APB_DATA_W'(budget.thermal_budget[core]);
    end
    for (int unsigned rail = 0; rail < NUM_RAILS; rail++) begin
      rail_words[rail][0] = APB_DATA_W'(est.rail_power[rail]);
      rail_words[rail][1] = APB_DATA_W'(est.rail_current[rail]);
      rail_words[rail][2] = APB_DATA_W'(est.rail_vavg[rail]);
      rail_words[rail][3] = APB_DATA_W'(est.rail_scale[rail]);
      rail_words[rail][4] = APB_DATA_W'(opstate.vforce[rail]);
      rail_words[rail][5] = APB_DATA_W'({
        opstate.rail_fault[rail], opstate.vfloor[rail], opstate.setpoint[rail]
      });
      rail_words[rail][6] = APB_DATA_W'(budget.rail_budget[rail]);
      rail_words[rail][7] = APB_DATA_W'(est.rail_recip[rail]);
    end
  end

  // Stage one: one word per group of eight cores, and one rail word
  logic [ FIELD_W-1:0] field;
  logic [MEMBER_W-1:0] member;
  logic [  RAIL_W-1:0] rail_index;

  assign field = word[FIELD_W-1:0];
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
        rail_word_q <= (32'(rail_index) < NUM_RAILS) ? rail_words[rail_index][field] : '0;
      end
    end
  end

  // Stage two: pick the group, zero when another space was read
  assign valid = stage_valid_q;
  logic [GROUP_SLOTS-1:0][APB_DATA_W-1:0] group_view;

  always_comb begin
    group_view = '0;
    group_view[GROUPS-1:0] = group_word_q;
  end

  assign rdata = ({APB_DATA_W{stage_rail_q}} & rail_word_q) |
      ({APB_DATA_W{stage_core_q}} & group_view[stage_group_q]);

endmodule
