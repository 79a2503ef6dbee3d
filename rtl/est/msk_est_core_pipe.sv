// Core power and current

module msk_est_core_pipe
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned UNIT_RECIP_W = 17,
    localparam int unsigned CORE_IDX_W = $clog2(NUM_CORES)
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic in_last,
    input logic [CORE_IDX_W-1:0] in_core,
    input activity_t in_activity,

    input scale_t [NUM_RAILS-1:0] scale,
    input power_t [NUM_CORES-1:0] leak,
    input recip_t [NUM_RAILS-1:0] recip,
    input logic [NUM_CORES-1:0][UNIT_RECIP_W-1:0] unit_recip,

    output logic unit_valid,
    output logic [CORE_IDX_W-1:0] unit_core,
    output activity_t unit,

    output logic power_valid,
    output logic [CORE_IDX_W-1:0] power_core,
    output power_t power,

    output logic current_valid,
    output logic current_last,
    output logic [CORE_IDX_W-1:0] current_core,
    output current_t current
);

  localparam int unsigned RAIL_IDX_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int unsigned NUM_STAGES = 9;
  localparam int unsigned POWER_STAGE = 5;
  localparam int unsigned UNIT_STAGE = 3;
  localparam int unsigned DYN_W = ACTIVITY_W + SCALE_W;
  localparam int unsigned UNIT_FULL_W = ACTIVITY_W + UNIT_RECIP_W;
  localparam int unsigned FULL_W = POWER_W + RECIP_W;
  localparam activity_t UNIT_MAX = '1;
  localparam power_t POWER_MAX = '1;
  localparam current_t CURRENT_MAX = '1;

  logic [NUM_STAGES-1:0] valid_pipe;
  logic [NUM_STAGES-1:0] last_pipe;
  logic [NUM_STAGES-1:0][CORE_IDX_W-1:0] core_pipe;

  // Partial product rows and their carry-save sums
  logic [SCALE_W-1:0][DYN_W-1:0] dynamic_rows;
  logic [UNIT_RECIP_W-1:0][UNIT_FULL_W-1:0] unit_rows;
  logic [RECIP_W-1:0][FULL_W-1:0] current_rows;
  logic [DYN_W-1:0] dynamic_sum_row;
  logic [DYN_W-1:0] dynamic_carry_row;
  logic [UNIT_FULL_W-1:0] unit_sum_row;
  logic [UNIT_FULL_W-1:0] unit_carry_row;
  logic [FULL_W-1:0] current_sum_row;
  logic [FULL_W-1:0] current_carry_row;
  logic [DYN_W-1:0] dynamic_product;
  logic [UNIT_FULL_W-1:0] unit_product;
  logic [FULL_W-1:0] current_product;
  logic [POWER_W:0] power_sum;

  // Pipeline registers
  activity_t s0_activity;
  scale_t s0_scale;
  logic [UNIT_RECIP_W-1:0] s0_unit_recip;
  logic [DYN_W-1:0] s1_dynamic_sum;
  logic [DYN_W-1:0] s1_dynamic_carry;
  logic [UNIT_FULL_W-1:0] s1_unit_sum;
  logic [UNIT_FULL_W-1:0] s1_unit_carry;
  logic [DYN_W-SCALE_FRAC-1:0] s2_dynamic;
  logic [UNIT_FULL_W-FREQ_INV_FRAC-1:0] s2_unit;
  power_t s3_dynamic;
  power_t s3_leak;
  activity_t s3_unit;
  logic [POWER_W:0] s4_sum;
  power_t s5_power;
  recip_t s5_recip;
  logic [FULL_W-1:0] s6_current_sum;
  logic [FULL_W-1:0] s6_current_carry;
  logic [FULL_W-RECIP_FRAC-1:0] s7_current;
  current_t s8_current;

  // Track valid, last and core through the stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      last_pipe  <= '0;
      core_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[NUM_STAGES-2:0], in_valid};
      last_pipe  <= {last_pipe[NUM_STAGES-2:0], in_last};
      core_pipe  <= {core_pipe[NUM_STAGES-2:0], in_core};
    end
  end

  // Stage 0: take the activity term, its rail's scale and its frequency reciprocal
  always_ff @(posedge clk) begin
    s0_activity <= in_activity;
    s0_scale <= scale[RAIL_IDX_W'(in_core>>3)];
    s0_unit_recip <= unit_recip[in_core];
  end

  // Stage 1: reduce the partial products of A * S and A * Q to two rows each
  always_comb begin
    for (int j = 0; j < SCALE_W; j++) begin
      dynamic_rows[j] = s0_scale[j] ? DYN_W'(s0_activity) << j : '0;
    end
    for (int j = 0; j < UNIT_RECIP_W; j++) begin
      unit_rows[j] = s0_unit_recip[j] ? UNIT_FULL_W'(s0_activity) << j : '0;
    end
  end

  msk_csa_tree #(
      .ROWS (SCALE_W),
      .WIDTH(DYN_W)
  ) u_dynamic_tree (
      .rows (dynamic_rows),
      .sum  (dynamic_sum_row),
      .carry(dynamic_carry_row)
  );

  msk_csa_tree #(
      .ROWS (UNIT_RECIP_W),
      .WIDTH(UNIT_FULL_W)
  ) u_unit_tree (
      .rows (unit_rows),
      .sum  (unit_sum_row),
      .carry(unit_carry_row)
  );

  always_ff @(posedge clk) begin
    s1_dynamic_sum <= dynamic_sum_row;
    s1_dynamic_carry <= dynamic_carry_row;
    s1_unit_sum <= unit_sum_row;
    s1_unit_carry <= unit_carry_row;
  end

  // Stage 2: add the rows and scale both products
  msk_est_split_add #(
      .WIDTH(DYN_W)
  ) u_dynamic_add (
      .left (s1_dynamic_sum),
      .right(s1_dynamic_carry),
      .sum  (dynamic_product)
  );

  msk_est_split_add #(
      .WIDTH(UNIT_FULL_W)
  ) u_unit_add (
      .left (s1_unit_sum),
      .right(s1_unit_carry),
      .sum  (unit_product)
  );

  always_ff @(posedge clk) begin
    s2_dynamic <= (DYN_W - SCALE_FRAC)'(dynamic_product >> SCALE_FRAC);
    s2_unit <= (UNIT_FULL_W - FREQ_INV_FRAC)'(unit_product >> FREQ_INV_FRAC);
  end

  // Stage 3: saturate the dynamic term and the activity per clock, fetch the leakage
  always_ff @(posedge clk) begin
    if (|s2_dynamic[DYN_W-SCALE_FRAC-1:POWER_W]) begin
      s3_dynamic <= POWER_MAX;
    end else begin
      s3_dynamic <= s2_dynamic[POWER_W-1:0];
    end
    if (|s2_unit[UNIT_FULL_W-FREQ_INV_FRAC-1:ACTIVITY_W]) begin
      s3_unit <= UNIT_MAX;
    end else begin
      s3_unit <= s2_unit[ACTIVITY_W-1:0];
    end
    s3_leak <= leak[core_pipe[2]];
  end

  assign unit_valid = valid_pipe[UNIT_STAGE];
  assign unit_core = core_pipe[UNIT_STAGE];
  assign unit = s3_unit;

  // Stage 4: add the leakage
  msk_est_split_add #(
      .WIDTH(POWER_W + 1)
  ) u_power_add (
      .left ({1'b0, s3_dynamic}),
      .right({1'b0, s3_leak}),
      .sum  (power_sum)
  );

  always_ff @(posedge clk) begin
    s4_sum <= power_sum;
  end

  // Stage 5: saturate the power, fetch the reciprocal
  always_ff @(posedge clk) begin
    s5_power <= s4_sum[POWER_W] ? POWER_MAX : s4_sum[POWER_W-1:0];
    s5_recip <= recip[RAIL_IDX_W'(core_pipe[4]>>3)];
  end

  assign power_valid = valid_pipe[POWER_STAGE];
  assign power_core = core_pipe[POWER_STAGE];
  assign power = s5_power;

  // Stage 6: reduce the partial products of P * R to two rows
  always_comb begin
    for (int j = 0; j < RECIP_W; j++) begin
      current_rows[j] = s5_recip[j] ? FULL_W'(s5_power) << j : '0;
    end
  end

  msk_csa_tree #(
      .ROWS (RECIP_W),
      .WIDTH(FULL_W)
  ) u_current_tree (
      .rows (current_rows),
      .sum  (current_sum_row),
      .carry(current_carry_row)
  );

  always_ff @(posedge clk) begin
    s6_current_sum   <= current_sum_row;
    s6_current_carry <= current_carry_row;
  end

  // Stage 7: add the rows and shift by 20
  msk_est_split_add #(
      .WIDTH(FULL_W)
  ) u_current_add (
      .left (s6_current_sum),
      .right(s6_current_carry),
      .sum  (current_product)
  );

  always_ff @(posedge clk) begin
    s7_current <= (FULL_W - RECIP_FRAC)'(current_product >> RECIP_FRAC);
  end

  // Stage 8: saturate the current
  always_ff @(posedge clk) begin
    if (|s7_current[FULL_W-RECIP_FRAC-1:CURRENT_W]) begin
      s8_current <= CURRENT_MAX;
    end else begin
      s8_current <= s7_current[CURRENT_W-1:0];
    end
  end

  assign current_valid = valid_pipe[NUM_STAGES-1];
  assign current_last = last_pipe[NUM_STAGES-1];
  assign current_core = core_pipe[NUM_STAGES-1];
  assign current = s8_current;

endmodule
