// Allocator demand ceiling

module msk_alloc_demand_ceiling
  import msk_pkg::*;
  import msk_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input level_t ceil_l[NUM_CORES],
    input level_t floor_l[NUM_CORES],
    input level_t kfloor[NUM_RAILS],
    output level_t demand_ceil[NUM_CORES],
    output level_t demand_ceil_volt[NUM_CORES]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;

  // Find the highest capped ceiling of every rail
  level_t rail_top[NUM_RAILS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic reach_t reach = '0;
      for (int j = 0; j < PER_RAIL; j++) reach = reach | reach_of(ceil_l[r*PER_RAIL+j]);
      rail_top[r] <= top_of(reach);
    end
  end

  // Price an active core at its capped ceiling and the rail's highest ceiling
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic level_t kf = kfloor[c/PER_RAIL];
      automatic level_t kt = rail_top[c/PER_RAIL];
      demand_ceil[c] <= ceil_l[c];
      demand_ceil_volt[c] <= (ceil_l[c] > floor_l[c] && kt > kf) ? kt : kf;
    end
  end

endmodule
