// Allocator shares and core limits

module msk_alloc_limits
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W,
    localparam int unsigned PKG_SUM_W = POWER_W + CORE_W
) (
    input logic clk,
    input logic capture,
    input logic [NUM_CORES-1:0] active,
    input logic [PKG_SUM_W-1:0] floor_total,
    input logic [RAIL_SUM_W-1:0] floor_rail[NUM_RAILS],
    input power_t floor_price[NUM_CORES],
    input budget_t grant,
    input budget_t rail_budget[NUM_RAILS],
    input power_t thermal[NUM_CORES],
    output power_t core_budget[NUM_CORES],
    output limit_e binding[NUM_CORES],
    output logic pkg_floored,
    output logic [NUM_RAILS-1:0] rail_floored,
    output logic [NUM_CORES-1:0] thermal_floored
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned ACTIVE_W = CORE_W + 1;
  localparam int unsigned RECIP17_W = 18;
  localparam int unsigned SHARE_SHIFT = 17;
  localparam int unsigned PARTS = 3;
  localparam int unsigned SLICE_W = BUDGET_W / PARTS;
  localparam int unsigned PART_W = SLICE_W + RECIP17_W;

  typedef logic [RECIP17_W-1:0] recip17_t;

  // Reciprocal of an active-core count, rounded down
  function automatic recip17_t recip_entry(int unsigned n);
    return (n == 0) ? '0 : recip17_t'((1 << SHARE_SHIFT) / n);
  endfunction

  typedef logic [PARTS-1:0][PART_W-1:0] parts_t;

  function automatic budget_t share_of(parts_t part);
    automatic logic [BUDGET_W+RECIP17_W-1:0] full = '0;
    for (int i = 0; i < PARTS; i++) begin
      full = full + ((BUDGET_W + RECIP17_W)'(part[i]) << (i * SLICE_W));
    end
    return BUDGET_W'(full >> SHARE_SHIFT);
  endfunction

  function automatic parts_t split_product(budget_t value, recip17_t recip);
    parts_t part;
    for (int i = 0; i < PARTS; i++) begin
      part[i] = value[i*SLICE_W+:SLICE_W] * recip;
    end
    return part;
  endfunction

  function automatic power_t sat_power(logic [BUDGET_W:0] value);
    return (value > (BUDGET_W + 1)'({POWER_W{1'b1}})) ? {POWER_W{1'b1}} : value[POWER_W-1:0];
  endfunction

  // Count the active cores
  logic [ACTIVE_W-1:0] active_count;
  logic [LOCAL_W:0] rail_active_count[NUM_RAILS];

  always_ff @(posedge clk) begin
    automatic logic [ACTIVE_W-1:0] total = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [LOCAL_W:0] count = '0;
      for (int j = 0; j < PER_RAIL; j++) count = count + (LOCAL_W + 1)'(active[r*PER_RAIL+j]);
      rail_active_count[r] <= count;
    end
    for (int r = 0; r < NUM_RAILS; r++) total = total + ACTIVE_W'(rail_active_count[r]);
    active_count <= total;
  end

  // Take the remainders above the floor prices
  budget_t  pkg_rem;
  budget_t  rail_rem  [NUM_RAILS];
  recip17_t pkg_recip;
  recip17_t rail_recip[NUM_RAILS];

  always_ff @(posedge clk) begin
    if (capture) begin
      pkg_floored <= BUDGET_W'(floor_total) > grant;
      pkg_rem <= grant - BUDGET_W'(floor_total);
      pkg_recip <= recip_entry(int'(active_count));
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_floored[r] <= BUDGET_W'(floor_rail[r]) > rail_budget[r];
        rail_rem[r] <= rail_budget[r] - BUDGET_W'(floor_rail[r]);
        rail_recip[r] <= recip_entry(int'(rail_active_count[r]));
      end
      for (int c = 0; c < NUM_CORES; c++) thermal_floored[c] <= floor_price[c] > thermal[c];
    end
  end

  // Split the share products
  parts_t  pkg_part;
  parts_t  rail_part [NUM_RAILS];
  budget_t pkg_share;
  budget_t rail_share[NUM_RAILS];

  always_ff @(posedge clk) begin
    pkg_part  <= split_product(pkg_rem, pkg_recip);
    pkg_share <= share_of(pkg_part);
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_part[r]  <= split_product(rail_rem[r], rail_recip[r]);
      rail_share[r] <= share_of(rail_part[r]);
    end
  end

  // Form the package and rail limits
  power_t limit_pkg [NUM_CORES];
  power_t limit_rail[NUM_CORES];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic budget_t pkg_slice = grant >> CORE_W;
      automatic budget_t rail_slice = rail_budget[c/PER_RAIL] >> LOCAL_W;
      automatic budget_t fp = BUDGET_W'(floor_price[c]);
      if (pkg_floored) begin
        limit_pkg[c] <= sat_power((BUDGET_W + 1)'((pkg_slice < fp) ? pkg_slice : fp));
      end else begin
        limit_pkg[c] <=
            sat_power((BUDGET_W + 1)'(fp) + (BUDGET_W + 1)'(active[c] ? pkg_share : '0));
      end
      if (rail_floored[c/PER_RAIL]) begin
        limit_rail[c] <= sat_power((BUDGET_W + 1)'((rail_slice < fp) ? rail_slice : fp));
      end else begin
        limit_rail[c] <= sat_power((BUDGET_W + 1)'(fp) +
                                   (BUDGET_W + 1)'(active[c] ? rail_share[c/PER_RAIL] : '0));
      end
    end
  end

  // Pick the tightest limit, narrower scope on a tie
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic logic t_le_r = thermal[c] <= limit_rail[c];
      automatic logic t_le_p = thermal[c] <= limit_pkg[c];
      automatic logic r_le_p = limit_rail[c] <= limit_pkg[c];
      if (t_le_r && t_le_p) begin
        core_budget[c] <= thermal[c];
        binding[c] <= LIMIT_THERMAL;
      end else if (r_le_p) begin
        core_budget[c] <= limit_rail[c];
        binding[c] <= LIMIT_RAIL;
      end else begin
        core_budget[c] <= limit_pkg[c];
        binding[c] <= LIMIT_PACKAGE;
      end
    end
  end

endmodule
