// Allocator trim pass

module msk_alloc_trim
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned PKG_SUM_W = POWER_W + CORE_W,
    localparam int unsigned DELTA_W = POWER_W + LOCAL_W + 1
) (
    input logic clk,
    input logic total_take,
    input logic [NUM_CORES-1:0] accept,
    input logic [NUM_CORES-1:0] rail_accept,
    input logic [NUM_CORES-1:0] payer,
    input logic [NUM_RAILS-1:0] lifted,
    input logic [DELTA_W-1:0] delta[NUM_CORES],
    input level_t level[NUM_CORES],
    input level_t floor_level[NUM_CORES],
    input power_t price[NUM_CORES],
    input power_t price_up[NUM_CORES],
    input power_t price_volt[NUM_CORES],
    input power_t price_low[NUM_CORES],
    input power_t price_low_volt[NUM_CORES],
    input budget_t grant,
    input logic [CORE_W-1:0] rot,
    input logic [PKG_SUM_W-1:0] price_total,
    output power_t fill_price[NUM_CORES],
    output logic keep,
    output logic [NUM_CORES-1:0] star,
    output logic [NUM_CORES-1:0] taken,
    output level_t final_level[NUM_CORES],
    output power_t final_price[NUM_CORES]
);

  // The fill round's results, prices and levels hold from the end of the
  // round until the allocation ends, so every stage reads them directly and
  // only the values derived here are pipelined.

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned RUN_W = POWER_W + CORE_W;
  localparam int unsigned EXCESS_W = PKG_SUM_W + 2;

  typedef logic [NUM_CORES-1:0] mask_t;
  typedef logic [NUM_CORES-1:0][RUN_W-1:0] run_vec_t;

  // Element i of the result is core (by + i)
  function automatic mask_t rotate_mask(mask_t value, logic [CORE_W-1:0] by);
    mask_t moved;
    for (int b = 0; b < CORE_W; b++) begin
      for (int i = 0; i < NUM_CORES; i++) moved[i] = value[(i+(1<<b))%NUM_CORES];
      if (by[b]) value = moved;
    end
    return value;
  endfunction

  // Core (by + i) of the result is element i
  function automatic mask_t unrotate_mask(mask_t value, logic [CORE_W-1:0] by);
    mask_t moved;
    for (int b = 0; b < CORE_W; b++) begin
      for (int i = 0; i < NUM_CORES; i++) moved[i] = value[(i+NUM_CORES-(1<<b))%NUM_CORES];
      if (by[b]) value = moved;
    end
    return value;
  endfunction

  function automatic run_vec_t rotate_run(run_vec_t value, logic [CORE_W-1:0] by);
    run_vec_t moved;
    for (int b = 0; b < CORE_W; b++) begin
      for (int i = 0; i < NUM_CORES; i++) moved[i] = value[(i+(1<<b))%NUM_CORES];
      if (by[b]) value = moved;
    end
    return value;
  endfunction

  // Lowest set bit, with a logarithmic OR of the bits below each one
  function automatic mask_t first_of(mask_t value);
    mask_t below = value << 1;
    for (int b = 0; b < CORE_W; b++) below = below | (below << (1 << b));
    return value & ~below;
  endfunction

  // Prices and levels after the fill round. A raised core is never lowered,
  // so only the others need a lowered price.
  power_t price_lowered[NUM_CORES];
  level_t fill_level[NUM_CORES];
  mask_t candidate;
  mask_t lowerable;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      fill_level[c] <= level[c] + level_t'(accept[c]);
      if (accept[c]) fill_price[c] <= price_up[c];
      else if (lifted[c/PER_RAIL]) fill_price[c] <= price_volt[c];
      else fill_price[c] <= price[c];
      price_lowered[c] <= lifted[c/PER_RAIL] ? price_low_volt[c] : price_low[c];
      candidate[c] <= rail_accept[c] && payer[c] && !accept[c];
      lowerable[c] <= !accept[c] && (level[c] > floor_level[c]);
    end
  end

  // Savings of a lowered core and the first candidate in rotating order
  power_t save_other[NUM_CORES];
  power_t save_lift [NUM_CORES];
  logic   found;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      save_other[c] <= (fill_price[c] > price_lowered[c]) ? fill_price[c] - price_lowered[c] : '0;
      save_lift[c]  <= (price_volt[c] > price_low_volt[c]) ? price_volt[c] - price_low_volt[c] : '0;
    end
    star  <= unrotate_mask(first_of(rotate_mask(candidate, rot)), rot);
    found <= |candidate;
  end

  // Pick each core's saving by its rail and rotate them into package order
  logic [NUM_RAILS-1:0] star_rail;
  logic [DELTA_W-1:0] star_delta;
  run_vec_t run[CORE_W+1];
  mask_t run_low;

  always_ff @(posedge clk) begin
    automatic run_vec_t saving;
    automatic mask_t low;
    automatic logic [DELTA_W-1:0] picked = '0;
    for (int r = 0; r < NUM_RAILS; r++) star_rail[r] <= |star[r*PER_RAIL+:PER_RAIL];
    for (int c = 0; c < NUM_CORES; c++) begin
      low[c] = lowerable[c] && !star[c];
      if (!low[c]) saving[c] = '0;
      else if (|star[(c/PER_RAIL)*PER_RAIL+:PER_RAIL]) saving[c] = RUN_W'(save_lift[c]);
      else saving[c] = RUN_W'(save_other[c]);
      if (star[c]) picked = picked | delta[c];
    end
    star_delta <= picked;
    run[0] <= rotate_run(saving, rot);
    run_low <= rotate_mask(low, rot);
  end

  // Prefix sums in package order
  for (genvar lv = 0; lv < CORE_W; lv++) begin : g_prefix
    always_ff @(posedge clk) begin
      for (int i = 0; i < NUM_CORES; i++) begin
        if (i >= (1 << lv)) run[lv+1][i] <= run[lv][i] + run[lv][i-(1<<lv)];
        else run[lv+1][i] <= run[lv][i];
      end
    end
  end

  // Package excess of the lift over the grant. The lift's charge is known
  // several cycles before the package total, so its difference from the
  // grant is taken first and the total then needs one add of two registers.
  logic [PKG_SUM_W-1:0] total_q;
  logic [EXCESS_W-1:0] charge_over;
  logic signed [EXCESS_W-1:0] excess;
  logic [EXCESS_W-1:0] excess_next;

  // The carry out of the modulo sum is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic excess_carry;
  // verilator lint_on UNUSEDSIGNAL

  msk_select_add #(
      .WIDTH(EXCESS_W),
      .SEGMENTS(2)
  ) u_excess_add (
      .left({2'b00, total_q}),
      .right(charge_over),
      .carry_in(1'b0),
      .sum(excess_next),
      .carry_out(excess_carry)
  );

  always_ff @(posedge clk) begin
    if (total_take) total_q <= price_total;
    charge_over <= EXCESS_W'(star_delta) - EXCESS_W'(grant);
    excess <= $signed(excess_next);
  end

  // Compare each core's running sums with the excess and the lift's charge
  mask_t short_of;
  mask_t reaches;
  mask_t under;
  logic  covered;

  always_ff @(posedge clk) begin
    covered <= (excess <= 0) && (star_delta != '0);
    for (int i = 0; i < NUM_CORES; i++) begin
      automatic logic [RUN_W-1:0] preceding = (i == 0) ? '0 : run[CORE_W][i-1];
      short_of[i] <= $signed(EXCESS_W'(preceding)) < excess;
      reaches[i] <= $signed(EXCESS_W'(run[CORE_W][i])) >= excess;
      under[i] <= EXCESS_W'(run[CORE_W][i]) < EXCESS_W'(star_delta);
    end
  end

  // Keep the lift when the lowered cores cover the excess and save less than
  // its charge. Only the last lowered core can reach the excess, so its
  // running sum is the total saving. Without an excess nothing is lowered.
  always_ff @(posedge clk) begin
    keep  <= found && (covered || |(run_low & short_of & reaches & under));
    taken <= unrotate_mask(run_low & short_of, rot);
  end

  // Apply the lift and the lowered levels
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      final_level[c] <= fill_level[c];
      final_price[c] <= fill_price[c];
      if (keep) begin
        if (star[c]) begin
          final_level[c] <= fill_level[c] + 1'b1;
          final_price[c] <= price_up[c];
        end else if (taken[c]) begin
          final_level[c] <= fill_level[c] - 1'b1;
          final_price[c] <= star_rail[c/PER_RAIL] ? price_low_volt[c] : price_lowered[c];
        end else if (star_rail[c/PER_RAIL]) begin
          final_price[c] <= price_volt[c];
        end
      end
    end
  end

endmodule
