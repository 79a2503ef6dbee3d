// Allocator demand-weighted shares

module msk_alloc_share_demand
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned STEPS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input key_t excess,
    input key_t demand_total,
    input logic [DEMAND_RECIP_W-1:0] demand_recip,
    input logic [DEMAND_SHIFT_W-1:0] demand_shift,
    input power_t demand[NUM_CORES],
    input power_t floor_price[NUM_CORES],
    output power_t limit[NUM_CORES]
);

  localparam int unsigned LANES = NUM_CORES / STEPS;
  localparam int unsigned PARTS = 3;
  localparam int unsigned RHO_W = DEMAND_RECIP_W;
  localparam int unsigned RHO_FRAC = 16;
  localparam int unsigned FACTOR_PARTS = 2;
  localparam int unsigned KEY_SLICE_W = (KEY_W + PARTS - 1) / PARTS;
  localparam int unsigned RECIP_SLICE_W = (DEMAND_RECIP_W + FACTOR_PARTS - 1) / FACTOR_PARTS;
  localparam int unsigned KEY_PART_W = KEY_SLICE_W + RECIP_SLICE_W;
  localparam int unsigned KEY_PRODUCT_W = KEY_W + DEMAND_RECIP_W;
  localparam int unsigned KEY_ROWS = PARTS * FACTOR_PARTS;
  localparam int unsigned SHARE_SLICE_W = (POWER_W + PARTS - 1) / PARTS;
  localparam int unsigned RHO_SLICE_W = (RHO_W + FACTOR_PARTS - 1) / FACTOR_PARTS;
  localparam int unsigned SHARE_PART_W = SHARE_SLICE_W + RHO_SLICE_W;
  localparam int unsigned SHARE_PRODUCT_W = POWER_W + RHO_W;
  localparam int unsigned LIMIT_ROWS = PARTS * FACTOR_PARTS + 1;
  localparam int unsigned PHASES = STEPS + 3;

  // Step the phases after the start
  logic [PHASES:1] phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= {phase[PHASES-1:1], start};
    end
  end

  // Multiply both the remainder and the total demand by the reciprocal, in
  // parts of both operands
  logic [RECIP_SLICE_W-1:0] recip_slice[FACTOR_PARTS];
  logic [KEY_PART_W-1:0] excess_part[PARTS][FACTOR_PARTS];
  logic [KEY_PART_W-1:0] total_part[PARTS][FACTOR_PARTS];
  logic excess_smaller;

  always_comb begin
    for (int j = 0; j < FACTOR_PARTS; j++) begin
      recip_slice[j] = RECIP_SLICE_W'(demand_recip >> (j * RECIP_SLICE_W));
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PARTS; i++) begin
      for (int j = 0; j < FACTOR_PARTS; j++) begin
        excess_part[i][j] <= KEY_PART_W'(KEY_SLICE_W'(excess >> (i * KEY_SLICE_W))) *
            KEY_PART_W'(recip_slice[j]);
        total_part[i][j] <= KEY_PART_W'(KEY_SLICE_W'(demand_total >> (i * KEY_SLICE_W))) *
            KEY_PART_W'(recip_slice[j]);
      end
    end
    excess_smaller <= excess < demand_total;
  end

  // Add up both products and keep the smaller one
  logic [KEY_ROWS-1:0][KEY_PRODUCT_W-1:0] excess_row;
  logic [KEY_ROWS-1:0][KEY_PRODUCT_W-1:0] total_row;
  logic [KEY_PRODUCT_W-1:0] excess_sum;
  logic [KEY_PRODUCT_W-1:0] excess_carry;
  logic [KEY_PRODUCT_W-1:0] total_sum;
  logic [KEY_PRODUCT_W-1:0] total_carry;
  logic [KEY_PRODUCT_W-1:0] excess_scaled;
  logic [KEY_PRODUCT_W-1:0] total_scaled;
  logic [KEY_PRODUCT_W-1:0] scaled;

  always_comb begin
    for (int i = 0; i < PARTS; i++) begin
      for (int j = 0; j < FACTOR_PARTS; j++) begin
        automatic int unsigned place = i * KEY_SLICE_W + j * RECIP_SLICE_W;
        excess_row[i*FACTOR_PARTS+j] = KEY_PRODUCT_W'(excess_part[i][j]) << place;
        total_row[i*FACTOR_PARTS+j]  = KEY_PRODUCT_W'(total_part[i][j]) << place;
      end
    end
  end

  msk_csa_tree #(
      .ROWS (KEY_ROWS),
      .WIDTH(KEY_PRODUCT_W)
  ) u_excess_csa (
      .rows (excess_row),
      .sum  (excess_sum),
      .carry(excess_carry)
  );

  msk_csa_tree #(
      .ROWS (KEY_ROWS),
      .WIDTH(KEY_PRODUCT_W)
  ) u_total_csa (
      .rows (total_row),
      .sum  (total_sum),
      .carry(total_carry)
  );

  // Add each pair in two halves side by side and pick the upper half by the
  // lower carry, because the synthesized adders ripple and a ripple over all
  // 47 bits misses the cycle at the slow corner
  localparam int unsigned LOW_W = KEY_PRODUCT_W / 2;

  function automatic logic [KEY_PRODUCT_W-1:0] split_add(logic [KEY_PRODUCT_W-1:0] left,
                                                         logic [KEY_PRODUCT_W-1:0] right);
    logic [LOW_W:0] low;
    logic [KEY_PRODUCT_W-LOW_W-1:0] high_zero;
    logic [KEY_PRODUCT_W-LOW_W-1:0] high_one;
    low = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
    high_zero = left[KEY_PRODUCT_W-1:LOW_W] + right[KEY_PRODUCT_W-1:LOW_W];
    high_one = left[KEY_PRODUCT_W-1:LOW_W] + right[KEY_PRODUCT_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_one : high_zero, low[LOW_W-1:0]};
  endfunction

  assign excess_scaled = split_add(excess_sum, excess_carry);
  assign total_scaled  = split_add(total_sum, total_carry);

  always_ff @(posedge clk) begin
    scaled <= excess_smaller ? excess_scaled : total_scaled;
  end

  // Scale to rho
  logic [RHO_W-1:0] rho;

  always_ff @(posedge clk) begin
    rho <= RHO_W'(scaled >> (int'(demand_shift) + 1));
  end

  // Select one block of demands per step
  power_t lane_value[LANES];

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      automatic power_t value = '0;
      for (int i = 0; i < STEPS; i++) begin
        if (phase[i+2]) value = value | demand[i*LANES+k];
      end
      lane_value[k] <= value;
    end
  end

  // Multiply the block by rho in parts of both operands
  logic [RHO_SLICE_W-1:0] rho_slice[FACTOR_PARTS];
  logic [SHARE_PART_W-1:0] lane_part[LANES][PARTS][FACTOR_PARTS];

  always_comb begin
    for (int j = 0; j < FACTOR_PARTS; j++) rho_slice[j] = RHO_SLICE_W'(rho >> (j * RHO_SLICE_W));
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < PARTS; i++) begin
        for (int j = 0; j < FACTOR_PARTS; j++) begin
          lane_part[k][i][j] <= SHARE_PART_W'(SHARE_SLICE_W'(lane_value[k] >> (i * SHARE_SLICE_W))) *
              SHARE_PART_W'(rho_slice[j]);
        end
      end
    end
  end

  // Add the parts to the block's floor prices, dropping rho's fraction
  logic [LIMIT_ROWS-1:0][SHARE_PRODUCT_W-1:0] lane_row[LANES];
  logic [SHARE_PRODUCT_W-1:0] lane_sum[LANES];
  logic [SHARE_PRODUCT_W-1:0] lane_carry[LANES];
  power_t lane_floor[LANES];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_floor[k] = '0;
      for (int i = 0; i < STEPS; i++) begin
        if (phase[i+4]) lane_floor[k] = lane_floor[k] | floor_price[i*LANES+k];
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    for (genvar i = 0; i < PARTS; i++) begin : g_part
      for (genvar j = 0; j < FACTOR_PARTS; j++) begin : g_factor
        assign lane_row[k][i*FACTOR_PARTS+j] = SHARE_PRODUCT_W'(lane_part[k][i][j]) <<
            (i * SHARE_SLICE_W + j * RHO_SLICE_W);
      end
    end
    assign lane_row[k][LIMIT_ROWS-1] = SHARE_PRODUCT_W'(lane_floor[k]) << RHO_FRAC;

    msk_csa_tree #(
        .ROWS (LIMIT_ROWS),
        .WIDTH(SHARE_PRODUCT_W)
    ) u_csa (
        .rows (lane_row[k]),
        .sum  (lane_sum[k]),
        .carry(lane_carry[k])
    );
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STEPS; i++) begin
      if (phase[i+4]) begin
        for (int k = 0; k < LANES; k++) begin
          automatic
          logic [POWER_W:0]
          total = (POWER_W + 1)'((lane_sum[k] + lane_carry[k]) >> RHO_FRAC);
          limit[i*LANES+k] <= total[POWER_W] ? '1 : total[POWER_W-1:0];
        end
      end
    end
  end

endmodule
