// Allocator reasons, flags and budgets out

module msk_alloc_output
  import msk_pkg::*;
#(
    parameter  int unsigned NUM_CORES  = 64,
    parameter  int unsigned NUM_RAILS  = 8,
    localparam int unsigned RAIL_SUM_W = POWER_W + $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned PKG_SUM_W  = POWER_W + $clog2(NUM_CORES)
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_first,
    input logic tables_ready,
    input logic out_state,
    input logic sat_capture,
    input logic guard_in_valid,

    input level_t final_level[NUM_CORES],
    input power_t final_price[NUM_CORES],
    input power_t price[NUM_CORES],
    input power_t core_budget[NUM_CORES],
    input limit_e binding[NUM_CORES],
    input logic moves_used,
    input logic [NUM_RAILS-1:0] rail_moves_in,
    input logic [NUM_CORES-1:0] thermal_moves_in,
    input level_t ceil_l[NUM_CORES],
    input level_t floor_l[NUM_CORES],
    input power_t thermal_l[NUM_CORES],
    input budget_t grant_l,
    input budget_t rail_budget_l[NUM_RAILS],
    input logic [PKG_SUM_W-1:0] sum_total,
    input logic [RAIL_SUM_W-1:0] sum_rail[NUM_RAILS],
    input logic share_pkg_floored,
    input logic [NUM_RAILS-1:0] share_rail_floored,
    input logic [NUM_CORES-1:0] share_thermal_floored,

    output logic guard_out_valid,
    output logic tgt_valid,
    output level_t tgt_level[NUM_CORES],
    output power_t tgt_budget[NUM_CORES],
    output limit_e tgt_reason[NUM_CORES],
    output logic pkg_floored,
    output logic [NUM_RAILS-1:0] rail_floored,
    output logic [NUM_CORES-1:0] thermal_floored,
    output logic pkg_saturated,
    output logic [NUM_RAILS-1:0] rail_saturated,
    output logic [NUM_CORES-1:0] thermal_saturated,
    output logic pkg_moves_used,
    output logic [NUM_RAILS-1:0] rail_moves_used,
    output logic [NUM_CORES-1:0] thermal_moves_used,
    output budget_t pkg_priced,
    output budget_t rail_priced[NUM_RAILS],
    output power_t thermal_priced[NUM_CORES]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;

  power_t proposed[NUM_CORES];
  limit_e final_reason[NUM_CORES];
  logic pkg_sat_n;
  logic [NUM_RAILS-1:0] rail_sat_n;
  logic [NUM_CORES-1:0] thermal_sat_n;
  logic [PKG_SUM_W-1:0] pkg_priced_n;
  logic [RAIL_SUM_W-1:0] rail_priced_n[NUM_RAILS];

  msk_alloc_flags #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_flags (
      .clk(clk),
      .sat_capture(sat_capture),
      .final_level(final_level),
      .final_price(final_price),
      .start_price(price),
      .core_budget(core_budget),
      .binding(binding),
      .ceil_level(ceil_l),
      .floor_level(floor_l),
      .thermal(thermal_l),
      .grant(grant_l),
      .rail_budget(rail_budget_l),
      .final_total(sum_total),
      .final_rail(sum_rail),
      .proposed(proposed),
      .final_reason(final_reason),
      .pkg_saturated(pkg_sat_n),
      .rail_saturated(rail_sat_n),
      .thermal_saturated(thermal_sat_n),
      .pkg_priced(pkg_priced_n),
      .rail_priced(rail_priced_n)
  );

  power_t guard_budget[NUM_CORES];

  msk_alloc_guard #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(guard_in_valid),
      .in_proposed(proposed),
      .in_thermal(thermal_l),
      .in_grant(grant_l),
      .in_rail_budget(rail_budget_l),
      .out_valid(guard_out_valid),
      .out_budget(guard_budget)
  );

  // An allocation that starts before the first commit has only zero tables
  logic alloc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) alloc_ready <= 1'b0;
    else if (alloc_first) alloc_ready <= tables_ready;
  end

  // Publish the targets and flags
  logic publish;
  assign publish = out_state && guard_out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tgt_valid <= 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        tgt_level[c]  <= '0;
        tgt_budget[c] <= '0;
        tgt_reason[c] <= LIMIT_NONE;
      end
      pkg_floored <= 1'b0;
      rail_floored <= '0;
      thermal_floored <= '0;
      pkg_saturated <= 1'b0;
      rail_saturated <= '0;
      thermal_saturated <= '0;
      pkg_moves_used <= 1'b0;
      rail_moves_used <= '0;
      thermal_moves_used <= '0;
      pkg_priced <= '0;
      for (int r = 0; r < NUM_RAILS; r++) rail_priced[r] <= '0;
      for (int c = 0; c < NUM_CORES; c++) thermal_priced[c] <= '0;
    end else begin
      tgt_valid <= publish;
      if (publish && alloc_ready) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          tgt_level[c]  <= final_level[c];
          tgt_budget[c] <= guard_budget[c];
          tgt_reason[c] <= final_reason[c];
        end
        pkg_floored <= share_pkg_floored;
        rail_floored <= share_rail_floored;
        thermal_floored <= share_thermal_floored;
        pkg_saturated <= pkg_sat_n;
        rail_saturated <= rail_sat_n;
        thermal_saturated <= thermal_sat_n;
        pkg_moves_used <= moves_used;
        for (int r = 0; r < NUM_RAILS; r++) begin
          automatic logic rail_bound = 1'b0;
          for (int c = r * PER_RAIL; c < (r + 1) * PER_RAIL; c++) begin
            rail_bound = rail_bound || (final_reason[c] == LIMIT_RAIL);
          end
          rail_moves_used[r] <= rail_moves_in[r] && !rail_bound;
        end
        for (int c = 0; c < NUM_CORES; c++) begin
          thermal_moves_used[c] <= thermal_moves_in[c] && (final_reason[c] != LIMIT_THERMAL);
        end
        pkg_priced <= BUDGET_W'(pkg_priced_n);
        for (int r = 0; r < NUM_RAILS; r++) rail_priced[r] <= BUDGET_W'(rail_priced_n[r]);
        for (int c = 0; c < NUM_CORES; c++) thermal_priced[c] <= final_price[c];
      end else if (publish) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          tgt_level[c]  <= floor_l[c];
          tgt_budget[c] <= '0;
          tgt_reason[c] <= LIMIT_NONE;
        end
        pkg_floored <= 1'b0;
        rail_floored <= '0;
        thermal_floored <= '0;
        pkg_saturated <= 1'b0;
        rail_saturated <= '0;
        thermal_saturated <= '0;
        pkg_moves_used <= 1'b0;
        rail_moves_used <= '0;
        thermal_moves_used <= '0;
        pkg_priced <= '0;
        for (int r = 0; r < NUM_RAILS; r++) rail_priced[r] <= '0;
        for (int c = 0; c < NUM_CORES; c++) thermal_priced[c] <= '0;
      end
    end
  end

endmodule
