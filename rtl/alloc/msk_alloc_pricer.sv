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
  localparam int unsigned HALF_W = ACTIVITY_W / 2;
  localparam int unsigned DYN_W = ACTIVITY_W + FS_W - FREQ_FRAC;
  localparam int unsigned LSUM_W = LEAK_W + 2;

  logic [LATENCY-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[LATENCY];

  // Stage 1: table reads
  activity_t s1_activity;
  freq_t s1_freq;
  scale_t s1_scale;
  logic [LEAK_VFRAC_W-1:0] s1_vfrac;
  logic [LEAK_TFRAC_W-1:0] s1_tfrac;
  leak_t s1_l00, s1_l01, s1_l10, s1_l11;

  // Stage 2: frequency-scale product, voltage differences
  activity_t s2_activity;
  logic [FS_W-1:0] s2_fs;
  logic signed [LEAK_W:0] s2_d0, s2_d1;
  logic [LEAK_VFRAC_W-1:0] s2_vfrac;
  logic [LEAK_TFRAC_W-1:0] s2_tfrac;
  leak_t s2_l00, s2_l01;

  // Stage 3: partial products
  logic [HALF_W+FS_W-1:0] s3_ph, s3_pl;
  logic signed [LEAK_W+LEAK_VFRAC_W+1:0] s3_m0, s3_m1;
  logic [LEAK_TFRAC_W-1:0] s3_tfrac;
  leak_t s3_l00, s3_l01;

  // Stage 4 to 8
  logic [DYN_W-1:0] s4_dyn, s5_dyn, s6_dyn, s7_dyn;
  logic signed [LSUM_W-1:0] s4_la, s4_lb, s5_la, s6_la;
  leak_t s7_lvt;
  logic signed [LSUM_W-1:0] s5_dt;
  logic [LEAK_TFRAC_W-1:0] s4_tfrac, s5_tfrac;
  logic signed [LSUM_W+LEAK_TFRAC_W:0] s6_mt;

  logic [2:0] vi, ti;
  logic [LEAK_VFRAC_W+2:0] voff;
  int unsigned row0, row1;

  always_comb begin
    voff = voffset[in_vlevel];
    vi   = voff[LEAK_VFRAC_W+2:LEAK_VFRAC_W];
    ti   = in_temp[TEMP_W-1:LEAK_TFRAC_W];
    row0 = int'(vi) * LEAK_POINTS + int'(ti);
    row1 = row0 + LEAK_POINTS;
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
    s1_freq     <= level_freq[in_level];
    s1_scale    <= vscale[in_vlevel];
    s1_vfrac    <= voff[LEAK_VFRAC_W-1:0];
    s1_tfrac    <= in_temp[LEAK_TFRAC_W-1:0];
    s1_l00      <= leak_grid[row0];
    s1_l01      <= leak_grid[row0+1];
    s1_l10      <= leak_grid[row1];
    s1_l11      <= leak_grid[row1+1];

    s2_activity <= s1_activity;
    s2_fs       <= FS_W'((FREQ_W + SCALE_W)'(s1_freq * s1_scale) >> SCALE_FRAC);
    s2_d0       <= $signed({1'b0, s1_l10}) - $signed({1'b0, s1_l00});
    s2_d1       <= $signed({1'b0, s1_l11}) - $signed({1'b0, s1_l01});
    s2_vfrac    <= s1_vfrac;
    s2_tfrac    <= s1_tfrac;
    s2_l00      <= s1_l00;
    s2_l01      <= s1_l01;

    s3_ph       <= s2_activity[ACTIVITY_W-1:HALF_W] * s2_fs;
    s3_pl       <= s2_activity[HALF_W-1:0] * s2_fs;
    s3_m0       <= s2_d0 * $signed({1'b0, s2_vfrac});
    s3_m1       <= s2_d1 * $signed({1'b0, s2_vfrac});
    s3_tfrac    <= s2_tfrac;
    s3_l00      <= s2_l00;
    s3_l01      <= s2_l01;

    s4_dyn      <= DYN_W'(s3_ph) + DYN_W'(s3_pl >> FREQ_FRAC);
    s4_la       <= $signed({2'b00, s3_l00}) + LSUM_W'(s3_m0 >>> LEAK_VFRAC_W);
    s4_lb       <= $signed({2'b00, s3_l01}) + LSUM_W'(s3_m1 >>> LEAK_VFRAC_W);
    s4_tfrac    <= s3_tfrac;

    s5_dyn      <= s4_dyn;
    s5_la       <= s4_la;
    s5_dt       <= s4_lb - s4_la;
    s5_tfrac    <= s4_tfrac;

    s6_dyn      <= s5_dyn;
    s6_la       <= s5_la;
    s6_mt       <= s5_dt * $signed({1'b0, s5_tfrac});

    s7_dyn      <= s6_dyn;
    s7_lvt      <= LEAK_W'(s6_la + LSUM_W'(s6_mt >>> LEAK_TFRAC_W));

    out_price   <= sat_price(s7_dyn, s7_lvt);
  end

  function automatic power_t sat_price(logic [DYN_W-1:0] dyn, leak_t lvt);
    logic [DYN_W:0] sum;
    sum = {1'b0, dyn} + (DYN_W + 1)'({lvt, 4'b0000});
    return (sum > (DYN_W + 1)'({POWER_W{1'b1}})) ? {POWER_W{1'b1}} : sum[POWER_W-1:0];
  endfunction

  assign out_valid = valid_q[LATENCY-1];
  assign out_tag   = tag_q[LATENCY-1];

endmodule
