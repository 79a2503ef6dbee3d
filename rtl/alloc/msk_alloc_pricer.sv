// Allocator price pipeline

module msk_alloc_pricer
  import msk_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input activity_t in_activity,
    input temp_t in_temp,
    input level_t in_level,
    input level_t in_vlevel,
    input freq_t in_freq,
    input logic in_use_freq,
    input scale_t in_scale,
    input logic [LEAK_VFRAC_W+2:0] in_voffset,

    input freq_t [NUM_LEVELS-1:0] level_freq,
    input scale_t [NUM_LEVELS-1:0] vscale,
    input logic [LEAK_VFRAC_W+2:0] voffset[NUM_LEVELS],
    input leak_t [LEAK_ENTRIES-1:0] leak_grid,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output power_t out_price
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned FS_W = FREQ_W + SCALE_W - SCALE_FRAC;
  localparam int unsigned DYN_W = ACTIVITY_W + FS_W - FREQ_FRAC;
  localparam int unsigned LSUM_W = LEAK_W + 2;
  localparam int unsigned CORNERS = 2;

  localparam int unsigned ACT_PARTS = 4;
  localparam int unsigned ACT_PART_W = ACTIVITY_W / ACT_PARTS;
  localparam int unsigned FS_PARTS = 2;
  localparam int unsigned FS_PART_W = FS_W / FS_PARTS;
  localparam int unsigned DYN_PART_W = ACT_PART_W + FS_PART_W;
  localparam int unsigned VFRAC_LOW_W = LEAK_VFRAC_W / 2;
  localparam int unsigned VFRAC_HIGH_W = LEAK_VFRAC_W - VFRAC_LOW_W;
  localparam int unsigned DIFF_LOW_W = (LEAK_W + 1) / 2;
  localparam int unsigned MV_HIGH_W = LEAK_W + 1 - DIFF_LOW_W + VFRAC_HIGH_W + 1;
  localparam int unsigned MV_LOW_W = DIFF_LOW_W + VFRAC_HIGH_W;
  localparam int unsigned CORNER_W = LEAK_W + LEAK_VFRAC_W + 3;
  localparam int unsigned LSUM_PART_W = LSUM_W / 3;
  localparam int unsigned WEIGHT_HIGH_W = LSUM_W - 2 * LSUM_PART_W + LEAK_TFRAC_W + 2;
  localparam int unsigned WEIGHT_LOW_W = LSUM_PART_W + LEAK_TFRAC_W + 1;
  localparam int unsigned TSUM_W = LSUM_W + LEAK_TFRAC_W + 2;

  logic [LATENCY-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[LATENCY];

  // Stage 1: operands and table indices
  activity_t s1_activity;
  level_t s1_level;
  level_t s1_vlevel;
  logic s1_use_freq;
  freq_t s1_in_freq;
  scale_t s1_in_scale;
  logic [LEAK_VFRAC_W+2:0] s1_in_voffset;
  temp_t s1_temp;

  // Stage 2: table reads, carry-save frequency-scale product, leakage reads
  localparam int unsigned FS_PRODUCT_W = FREQ_W + SCALE_W;
  localparam int unsigned FS_SEGMENTS = 4;
  activity_t s2_activity;
  logic [FS_PRODUCT_W-1:0] s2_fs_sum, s2_fs_carry;
  logic [LEAK_VFRAC_W-1:0] s2_vfrac;
  logic [LEAK_TFRAC_W-1:0] s2_tfrac;
  leak_t s2_l00, s2_l01, s2_l10, s2_l11;

  // Stage 3: frequency-scale product, voltage differences
  activity_t s3_activity;
  logic [FS_W-1:0] s3_fs;
  logic signed [LEAK_W:0] s3_d0, s3_d1;
  // Each corner reads its own copy of the voltage fraction, kept apart
  // because synthesis joins equal registers
  (* keep *)logic [LEAK_VFRAC_W-1:0] s3_vfrac [CORNERS];
  logic [LEAK_TFRAC_W-1:0] s3_tfrac;
  leak_t s3_l00, s3_l01;

  // Stage 4: partial products of parts of the activity and the frequency-scale
  // product, and of halves of the grid difference and the voltage fraction
  logic [DYN_PART_W-1:0] s4_dyn_part[ACT_PARTS][FS_PARTS];
  logic signed [MV_HIGH_W-1:0] s4_m0_high_high, s4_m0_high_low, s4_m1_high_high, s4_m1_high_low;
  logic [MV_LOW_W-1:0] s4_m0_low_high, s4_m0_low_low, s4_m1_low_high, s4_m1_low_low;
  logic [LEAK_TFRAC_W-1:0] s4_tfrac;
  leak_t s4_l00, s4_l01;

  // Stage 5: activity products, corners at the rail voltage
  logic [DYN_W-1:0] s5_ph, s5_pl, s6_dyn, s7_dyn;
  logic signed [LSUM_W-1:0] s5_la, s5_lb;
  logic [LEAK_TFRAC_W-1:0] s5_tfrac;
  logic [  LEAK_TFRAC_W:0] s5_tfrac_rest;

  // Stage 6 and 7: temperature weights, by the thirds of each corner
  logic signed [WEIGHT_HIGH_W-1:0] s6_wa_high, s6_wb_high;
  logic [WEIGHT_LOW_W-1:0] s6_wa_mid, s6_wa_low, s6_wb_mid, s6_wb_low;
  leak_t s7_lvt;

  // Read the frequency, scale and voltage tables one cycle after the issue,
  // so that no table read follows the lanes' level selects. The tables must
  // therefore hold for a cycle after the issue, as the leakage grid already
  // must. Take the window's own scale and voltage with its average frequency.
  freq_t freq;
  scale_t scale;
  logic [LEAK_VFRAC_W+2:0] voff;

  always_comb begin
    freq  = s1_use_freq ? s1_in_freq : level_freq[s1_level];
    scale = s1_use_freq ? s1_in_scale : vscale[s1_vlevel];
    voff  = s1_use_freq ? s1_in_voffset : voffset[s1_vlevel];
  end

  // Multiply the frequency by the scale in carry-save form, and add the two
  // rows by segments in the next stage, because a plain product ends in one
  // long ripple adder. The bits below the scale's fraction and the carry out
  // are dropped.
  logic [FS_PRODUCT_W-1:0] fs_sum, fs_carry;
  // verilator lint_off UNUSEDSIGNAL
  logic [FS_PRODUCT_W-1:0] fs_product;
  logic fs_carry_out;
  // verilator lint_on UNUSEDSIGNAL

  msk_csa_multiply #(
      .LEFT_W(FREQ_W),
      .RIGHT_W(SCALE_W),
      .PRODUCT_W(FS_PRODUCT_W)
  ) u_fs_multiply (
      .left (freq),
      .right(scale),
      .sum  (fs_sum),
      .carry(fs_carry)
  );

  msk_select_add #(
      .WIDTH(FS_PRODUCT_W),
      .SEGMENTS(FS_SEGMENTS)
  ) u_fs_add (
      .left(s2_fs_sum),
      .right(s2_fs_carry),
      .carry_in(1'b0),
      .sum(fs_product),
      .carry_out(fs_carry_out)
  );

  // Multiply each part of the activity by each part of the frequency-scale
  // product in carry-save form
  logic [DYN_PART_W-1:0] dyn_sum  [ACT_PARTS][FS_PARTS];
  logic [DYN_PART_W-1:0] dyn_carry[ACT_PARTS][FS_PARTS];

  for (genvar i = 0; i < ACT_PARTS; i++) begin : g_act_part
    for (genvar j = 0; j < FS_PARTS; j++) begin : g_fs_part
      msk_csa_multiply #(
          .LEFT_W(FS_PART_W),
          .RIGHT_W(ACT_PART_W),
          .PRODUCT_W(DYN_PART_W)
      ) u_dyn_multiply (
          .left (s3_fs[j*FS_PART_W+:FS_PART_W]),
          .right(s3_activity[i*ACT_PART_W+:ACT_PART_W]),
          .sum  (dyn_sum[i][j]),
          .carry(dyn_carry[i][j])
      );
    end
  end

  // Table indices, kept narrow so that no read can pass the end
  localparam int unsigned GRID_INDEX_W = $clog2(LEAK_ENTRIES);
  localparam int unsigned GRID_SLOTS = 1 << GRID_INDEX_W;

  logic [2:0] vi, ti;
  logic [GRID_INDEX_W-1:0] row0, row1;
  leak_t [GRID_SLOTS-1:0] grid;

  always_comb begin
    vi = voff[LEAK_VFRAC_W+2:LEAK_VFRAC_W];
    ti = s1_temp[TEMP_W-1:LEAK_TFRAC_W];
    row0 = GRID_INDEX_W'(vi) * GRID_INDEX_W'(LEAK_POINTS) + GRID_INDEX_W'(ti);
    row1 = row0 + GRID_INDEX_W'(LEAK_POINTS);
    grid = '0;
    grid[LEAK_ENTRIES-1:0] = leak_grid;
  end

  // Advance valid and tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    for (int s = 1; s < LATENCY; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    s1_activity <= in_activity;
    s1_level <= in_level;
    s1_vlevel <= in_vlevel;
    s1_use_freq <= in_use_freq;
    s1_in_freq <= in_freq;
    s1_in_scale <= in_scale;
    s1_in_voffset <= in_voffset;
    s1_temp <= in_temp;

    s2_activity <= s1_activity;
    s2_fs_sum <= fs_sum;
    s2_fs_carry <= fs_carry;
    s2_vfrac <= voff[LEAK_VFRAC_W-1:0];
    s2_tfrac <= s1_temp[LEAK_TFRAC_W-1:0];
    s2_l00 <= grid[row0];
    s2_l01 <= grid[row0+1'b1];
    s2_l10 <= grid[row1];
    s2_l11 <= grid[row1+1'b1];

    s3_activity <= s2_activity;
    s3_fs <= fs_product[FS_PRODUCT_W-1:SCALE_FRAC];
    s3_d0 <= $signed({1'b0, s2_l10}) - $signed({1'b0, s2_l00});
    s3_d1 <= $signed({1'b0, s2_l11}) - $signed({1'b0, s2_l01});
    for (int k = 0; k < CORNERS; k++) s3_vfrac[k] <= s2_vfrac;
    s3_tfrac <= s2_tfrac;
    s3_l00   <= s2_l00;
    s3_l01   <= s2_l01;

    for (int i = 0; i < ACT_PARTS; i++) begin
      for (int j = 0; j < FS_PARTS; j++) begin
        s4_dyn_part[i][j] <= dyn_sum[i][j] + dyn_carry[i][j];
      end
    end
    s4_m0_high_high <= voltage_high(
        s3_d0[LEAK_W:DIFF_LOW_W], s3_vfrac[0][LEAK_VFRAC_W-1:VFRAC_LOW_W]
    );
    s4_m0_high_low <= voltage_high(
        s3_d0[LEAK_W:DIFF_LOW_W], VFRAC_HIGH_W'(s3_vfrac[0][VFRAC_LOW_W-1:0])
    );
    s4_m0_low_high <= voltage_low(s3_d0[DIFF_LOW_W-1:0], s3_vfrac[0][LEAK_VFRAC_W-1:VFRAC_LOW_W]);
    s4_m0_low_low <= voltage_low(
        s3_d0[DIFF_LOW_W-1:0], VFRAC_HIGH_W'(s3_vfrac[0][VFRAC_LOW_W-1:0])
    );
    s4_m1_high_high <= voltage_high(
        s3_d1[LEAK_W:DIFF_LOW_W], s3_vfrac[1][LEAK_VFRAC_W-1:VFRAC_LOW_W]
    );
    s4_m1_high_low <= voltage_high(
        s3_d1[LEAK_W:DIFF_LOW_W], VFRAC_HIGH_W'(s3_vfrac[1][VFRAC_LOW_W-1:0])
    );
    s4_m1_low_high <= voltage_low(s3_d1[DIFF_LOW_W-1:0], s3_vfrac[1][LEAK_VFRAC_W-1:VFRAC_LOW_W]);
    s4_m1_low_low <= voltage_low(
        s3_d1[DIFF_LOW_W-1:0], VFRAC_HIGH_W'(s3_vfrac[1][VFRAC_LOW_W-1:0])
    );
    s4_tfrac <= s3_tfrac;
    s4_l00 <= s3_l00;
    s4_l01 <= s3_l01;

    s5_ph <= activity_half(s4_dyn_part[ACT_PARTS/2:ACT_PARTS-1]);
    s5_pl <= activity_half(s4_dyn_part[0:ACT_PARTS/2-1]);
    s5_la <= corner_at_voltage(
        s4_l00, s4_m0_high_high, s4_m0_high_low, s4_m0_low_high, s4_m0_low_low
    );
    s5_lb <= corner_at_voltage(
        s4_l01, s4_m1_high_high, s4_m1_high_low, s4_m1_low_high, s4_m1_low_low
    );
    s5_tfrac <= s4_tfrac;
    s5_tfrac_rest <= (LEAK_TFRAC_W + 1)'(1 << LEAK_TFRAC_W) - (LEAK_TFRAC_W + 1)'(s4_tfrac);

    // Weigh the corners as la * (1 - t) + lb * t, which equals la + (lb - la) * t
    s6_dyn <= DYN_W'(s5_ph) + DYN_W'(s5_pl >> FREQ_FRAC);
    s6_wa_high <= $signed(s5_la[LSUM_W-1:2*LSUM_PART_W]) * $signed({1'b0, s5_tfrac_rest});
    s6_wa_mid <= s5_la[LSUM_PART_W+:LSUM_PART_W] * s5_tfrac_rest;
    s6_wa_low <= s5_la[LSUM_PART_W-1:0] * s5_tfrac_rest;
    s6_wb_high <= $signed(s5_lb[LSUM_W-1:2*LSUM_PART_W]) * $signed({2'b00, s5_tfrac});
    s6_wb_mid <= s5_lb[LSUM_PART_W+:LSUM_PART_W] * (LEAK_TFRAC_W + 1)'(s5_tfrac);
    s6_wb_low <= s5_lb[LSUM_PART_W-1:0] * (LEAK_TFRAC_W + 1)'(s5_tfrac);

    s7_dyn <= s6_dyn;
    s7_lvt <= leak_at_temp(s6_wa_high, s6_wa_mid, s6_wa_low, s6_wb_high, s6_wb_mid, s6_wb_low);

    out_price <= sat_price(s7_dyn, s7_lvt);
  end

  // Add up one half of the activity times the frequency-scale product
  function automatic logic [DYN_W-1:0] activity_half(
      logic [DYN_PART_W-1:0] part[ACT_PARTS/2][FS_PARTS]);
    logic [DYN_W-1:0] total = '0;
    for (int i = 0; i < ACT_PARTS / 2; i++) begin
      for (int j = 0; j < FS_PARTS; j++) begin
        total = total + (DYN_W'(part[i][j]) << (i * ACT_PART_W + j * FS_PART_W));
      end
    end
    return total;
  endfunction

  // Multiply the signed high or the unsigned low half of a grid difference
  // by a part of the voltage fraction
  function automatic logic signed [MV_HIGH_W-1:0] voltage_high(
      logic [LEAK_W-DIFF_LOW_W:0] difference, logic [VFRAC_HIGH_W-1:0] fraction);
    return $signed(difference) * $signed({1'b0, fraction});
  endfunction

  function automatic logic [MV_LOW_W-1:0] voltage_low(logic [DIFF_LOW_W-1:0] difference,
                                                      logic [VFRAC_HIGH_W-1:0] fraction);
    return difference * fraction;
  endfunction

  // Add the grid value above the fraction bits, so that it and the four
  // partial products meet in one carry-save tree and the arithmetic shift
  // floors exactly as a shift of the whole product would.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [LSUM_W-1:0] corner_at_voltage(
      leak_t grid_value, logic signed [MV_HIGH_W-1:0] high_high,
      logic signed [MV_HIGH_W-1:0] high_low, logic [MV_LOW_W-1:0] low_high,
      logic [MV_LOW_W-1:0] low_low);
    logic signed [CORNER_W-1:0] total;
    total = ($signed(CORNER_W'(grid_value)) <<< LEAK_VFRAC_W) +
        ($signed(CORNER_W'(high_high)) <<< (DIFF_LOW_W + VFRAC_LOW_W)) +
        ($signed(CORNER_W'(high_low)) <<< DIFF_LOW_W) +
        ($signed(CORNER_W'(low_high)) <<< VFRAC_LOW_W) + $signed(CORNER_W'(low_low));
    return LSUM_W'(total >>> LEAK_VFRAC_W);
  endfunction

  // Keep the result bits of the weighted sum
  function automatic leak_t leak_at_temp(
      logic signed [WEIGHT_HIGH_W-1:0] a_high, logic [WEIGHT_LOW_W-1:0] a_mid,
      logic [WEIGHT_LOW_W-1:0] a_low, logic signed [WEIGHT_HIGH_W-1:0] b_high,
      logic [WEIGHT_LOW_W-1:0] b_mid, logic [WEIGHT_LOW_W-1:0] b_low);
    logic signed [TSUM_W-1:0] total;
    total = ($signed(TSUM_W'(a_high)) <<< (2 * LSUM_PART_W)) +
        ($signed(TSUM_W'(a_mid)) <<< LSUM_PART_W) + $signed(TSUM_W'(a_low)) +
        ($signed(TSUM_W'(b_high)) <<< (2 * LSUM_PART_W)) +
        ($signed(TSUM_W'(b_mid)) <<< LSUM_PART_W) + $signed(TSUM_W'(b_low));
    return total[LEAK_TFRAC_W+:LEAK_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic power_t sat_price(logic [DYN_W-1:0] dyn, leak_t lvt);
    logic [DYN_W:0] sum;
    sum = {1'b0, dyn} + (DYN_W + 1)'({lvt, 4'b0000});
    return (sum > (DYN_W + 1)'({POWER_W{1'b1}})) ? {POWER_W{1'b1}} : sum[POWER_W-1:0];
  endfunction

  assign out_valid = valid_q[LATENCY-1];
  assign out_tag   = tag_q[LATENCY-1];

endmodule
