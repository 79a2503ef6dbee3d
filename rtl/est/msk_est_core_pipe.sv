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
  localparam int unsigned NUM_STAGES = 10;
  localparam int unsigned POWER_STAGE = 5;
  localparam int unsigned UNIT_STAGE = 4;
  localparam int unsigned SPLIT = 12;
  localparam int unsigned DYN_PART_W = ACTIVITY_W - SPLIT + SCALE_W;
  localparam int unsigned DYN_W = ACTIVITY_W + SCALE_W;
  localparam int unsigned PART_W = 2 * SPLIT;
  localparam int unsigned MID_W = PART_W + 1;
  localparam int unsigned OUTER_W = 2 * PART_W;
  localparam int unsigned FULL_W = POWER_W + RECIP_W + 1;
  localparam int unsigned UNIT_PART_W = ACTIVITY_W - SPLIT + UNIT_RECIP_W;
  localparam int unsigned RECIP_SPLIT = 9;
  localparam int unsigned RECIP_HIGH_W = UNIT_RECIP_W - RECIP_SPLIT;
  localparam int unsigned QUARTER_LOW_W = SPLIT + RECIP_SPLIT;
  localparam int unsigned QUARTER_HIGH_W = SPLIT + RECIP_HIGH_W;
  localparam int unsigned UNIT_FULL_W = ACTIVITY_W + UNIT_RECIP_W;
  localparam activity_t UNIT_MAX = '1;
  localparam power_t POWER_MAX = '1;
  localparam current_t CURRENT_MAX = '1;

  logic [NUM_STAGES-1:0] valid_pipe;
  logic [NUM_STAGES-1:0] last_pipe;
  logic [NUM_STAGES-1:0][CORE_IDX_W-1:0] core_pipe;

  activity_t s0_activity;
  scale_t s0_scale;
  logic [UNIT_RECIP_W-1:0] s0_unit_recip;
  logic [QUARTER_HIGH_W-1:0] s1_unit_hh;
  logic [QUARTER_LOW_W-1:0] s1_unit_hl;
  logic [QUARTER_HIGH_W-1:0] s1_unit_lh;
  logic [QUARTER_LOW_W-1:0] s1_unit_ll;
  logic [UNIT_PART_W-1:0] s2_unit_high;
  logic [UNIT_PART_W-1:0] s2_unit_low;
  logic [UNIT_FULL_W-FREQ_INV_FRAC-1:0] s3_unit;
  activity_t s4_unit;
  logic [DYN_PART_W-1:0] s1_high;
  logic [DYN_PART_W-1:0] s1_low;
  logic [DYN_W-SCALE_FRAC-1:0] s2_dynamic;
  power_t s3_dynamic;
  power_t s3_leak;
  logic [POWER_W:0] s4_sum;
  power_t s5_power;
  recip_t s5_recip;
  logic [PART_W-1:0] s6_hh;
  logic [PART_W-1:0] s6_hl;
  logic [PART_W-1:0] s6_lh;
  logic [PART_W-1:0] s6_ll;
  logic [MID_W-1:0] s7_mid;
  logic [OUTER_W-1:0] s7_outer;
  logic [FULL_W-RECIP_FRAC-1:0] s8_full;
  current_t s9_current;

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

  // Take the activity term, its rail's scale and its frequency reciprocal
  always_ff @(posedge clk) begin
    s0_activity <= in_activity;
    s0_scale <= scale[RAIL_IDX_W'(in_core>>3)];
    s0_unit_recip <= unit_recip[in_core];
  end

  // Multiply A by Q in four partial products
  always_ff @(posedge clk) begin
    s1_unit_hh <= QUARTER_HIGH_W'(s0_activity[ACTIVITY_W-1:SPLIT]) *
        QUARTER_HIGH_W'(s0_unit_recip[UNIT_RECIP_W-1:RECIP_SPLIT]);
    s1_unit_hl <= QUARTER_LOW_W'(s0_activity[ACTIVITY_W-1:SPLIT]) *
        QUARTER_LOW_W'(s0_unit_recip[RECIP_SPLIT-1:0]);
    s1_unit_lh <= QUARTER_HIGH_W'(s0_activity[SPLIT-1:0]) *
        QUARTER_HIGH_W'(s0_unit_recip[UNIT_RECIP_W-1:RECIP_SPLIT]);
    s1_unit_ll <= QUARTER_LOW_W'(s0_activity[SPLIT-1:0]) *
        QUARTER_LOW_W'(s0_unit_recip[RECIP_SPLIT-1:0]);
  end

  // Form the products of each half of A
  always_ff @(posedge clk) begin
    s2_unit_high <= {s1_unit_hh, RECIP_SPLIT'(0)} + UNIT_PART_W'(s1_unit_hl);
    s2_unit_low  <= {s1_unit_lh, RECIP_SPLIT'(0)} + UNIT_PART_W'(s1_unit_ll);
  end

  // Join the halves
  always_ff @(posedge clk) begin
    s3_unit <= (UNIT_FULL_W - FREQ_INV_FRAC)'(({s2_unit_high, SPLIT'(0)} +
        UNIT_FULL_W'(s2_unit_low)) >> FREQ_INV_FRAC);
  end

  // Saturate the activity per clock
  always_ff @(posedge clk) begin
    if (|s3_unit[UNIT_FULL_W-FREQ_INV_FRAC-1:ACTIVITY_W]) begin
      s4_unit <= UNIT_MAX;
    end else begin
      s4_unit <= s3_unit[ACTIVITY_W-1:0];
    end
  end

  assign unit_valid = valid_pipe[UNIT_STAGE];
  assign unit_core = core_pipe[UNIT_STAGE];
  assign unit = s4_unit;

  // Multiply A by S in two halves
  always_ff @(posedge clk) begin
    s1_high <= DYN_PART_W'(s0_activity[ACTIVITY_W-1:SPLIT]) * DYN_PART_W'(s0_scale);
    s1_low  <= DYN_PART_W'(s0_activity[SPLIT-1:0]) * DYN_PART_W'(s0_scale);
  end

  // Join the halves
  always_ff @(posedge clk) begin
    s2_dynamic <= (DYN_W - SCALE_FRAC)'(({s1_high, SPLIT'(0)} + DYN_W'(s1_low)) >> SCALE_FRAC);
  end

  // Saturate the dynamic term, fetch the leakage
  always_ff @(posedge clk) begin
    if (|s2_dynamic[DYN_W-SCALE_FRAC-1:POWER_W]) begin
      s3_dynamic <= POWER_MAX;
    end else begin
      s3_dynamic <= s2_dynamic[POWER_W-1:0];
    end
    s3_leak <= leak[core_pipe[2]];
  end

  // Add the leakage
  always_ff @(posedge clk) begin
    s4_sum <= {1'b0, s3_dynamic} + {1'b0, s3_leak};
  end

  // Saturate the power, fetch the reciprocal
  always_ff @(posedge clk) begin
    s5_power <= s4_sum[POWER_W] ? POWER_MAX : s4_sum[POWER_W-1:0];
    s5_recip <= recip[RAIL_IDX_W'(core_pipe[4]>>3)];
  end

  assign power_valid = valid_pipe[POWER_STAGE];
  assign power_core = core_pipe[POWER_STAGE];
  assign power = s5_power;

  // Multiply P by R in four partial products
  always_ff @(posedge clk) begin
    s6_hh <= PART_W'(s5_power[POWER_W-1:SPLIT]) * PART_W'(s5_recip[RECIP_W-1:SPLIT]);
    s6_hl <= PART_W'(s5_power[POWER_W-1:SPLIT]) * PART_W'(s5_recip[SPLIT-1:0]);
    s6_lh <= PART_W'(s5_power[SPLIT-1:0]) * PART_W'(s5_recip[RECIP_W-1:SPLIT]);
    s6_ll <= PART_W'(s5_power[SPLIT-1:0]) * PART_W'(s5_recip[SPLIT-1:0]);
  end

  // Add the middle products, place the outer ones side by side
  always_ff @(posedge clk) begin
    s7_mid   <= MID_W'(s6_hl) + MID_W'(s6_lh);
    s7_outer <= {s6_hh, s6_ll};
  end

  // Add the middle at its weight
  always_ff @(posedge clk) begin
    s8_full <= (FULL_W - RECIP_FRAC)'((s7_outer + FULL_W'({s7_mid, SPLIT'(0)})) >> RECIP_FRAC);
  end

  // Saturate the current
  always_ff @(posedge clk) begin
    if (|s8_full[FULL_W-RECIP_FRAC-1:CURRENT_W]) begin
      s9_current <= CURRENT_MAX;
    end else begin
      s9_current <= s8_full[CURRENT_W-1:0];
    end
  end

  assign current_valid = valid_pipe[NUM_STAGES-1];
  assign current_last = last_pipe[NUM_STAGES-1];
  assign current_core = core_pipe[NUM_STAGES-1];
  assign current = s9_current;

endmodule
