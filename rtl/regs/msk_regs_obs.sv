// Observation words of the estimator, thermal manager, allocator and sequencer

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

  localparam int unsigned FIELDS = 8;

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

  // Read pipeline
  msk_regs_obs_pipe #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .CORE_FIELDS(FIELDS),
      .RAIL_FIELDS(FIELDS),
      .CORE_BASE(ADDR_CORE_POWER),
      .RAIL_BASE(ADDR_RAIL_POWER),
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
