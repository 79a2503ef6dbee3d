// Thermal manager checker

module msk_thermal_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input temp_t [NUM_CORES-1:0] temp_code,
    input logic [NUM_CORES-1:0] temp_valid,
    input logic [NUM_CORES-1:0] sampled,
    input logic [NUM_CORES-1:0][TEMP_W+TEMP_FILT_FRAC-1:0] filt,
    input logic [NUM_CORES-1:0] trip,
    input logic [NUM_CORES-1:0] trip_set,
    input logic critical,
    input logic critical_set,
    input logic hot_sync,
    input timer_t hold,
    input logic ext_hot,
    input logic ext_hot_set,
    input level_t [NUM_CORES-1:0] cap,
    msk_cfg_if.therm cfg
);

  localparam int unsigned FILT_W = TEMP_W + TEMP_FILT_FRAC;

  logic [NUM_CORES-1:0][FILT_W-1:0] target;
  logic [NUM_CORES-1:0][FILT_W-1:0] target_prev;
  logic [NUM_CORES-1:0][FILT_W-1:0] filt_prev;
  logic [NUM_CORES-1:0] trip_prev;
  logic critical_prev;
  logic ext_hot_prev;
  timer_t hold_prev;
  level_t trip_level_prev;
  level_t hot_level_prev;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      target[c] = {temp_code[c], {TEMP_FILT_FRAC{1'b0}}};
    end
  end

  // Keep last cycle's values, the critical latch as the unit keeps it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trip_prev <= '0;
      critical_prev <= warm_rst && critical;
      ext_hot_prev <= 1'b0;
    end else begin
      trip_prev <= trip;
      critical_prev <= critical;
      ext_hot_prev <= ext_hot;
    end
    target_prev <= target;
    filt_prev <= filt;
    hold_prev <= hold;
    trip_level_prev <= cfg.trip_level;
    hot_level_prev <= cfg.hot_level;
  end

  // Critical shutdown and event pulses
  critical_latched :
  assert property (@(posedge clk) disable iff (!rst_n) critical |=> critical);

  // Only a power-on reset clears the latch, and no reset cycle sets it
  critical_kept_in_warm_reset :
  assert property (@(posedge clk) !rst_n && warm_rst |=> critical == $past(critical));

  critical_cleared_by_power_on_reset :
  assert property (@(posedge clk) !rst_n && !warm_rst |=> !critical);

  critical_set_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !critical_set);

  critical_set_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    critical_set == (critical && !critical_prev));

  external_hot_set_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) ext_hot_set == (ext_hot && !ext_hot_prev));

  hold_counts_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    !hot_sync && hold != '0 |=> hold == hold_prev - 1'b1);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    trip_set_on_rise :
    assert property (@(posedge clk) disable iff (!rst_n) trip_set[c] == (trip[c] && !trip_prev[c]));

    cap_zero_when_critical :
    assert property (@(posedge clk) disable iff (!rst_n) critical |=> cap[c] == '0);

    cap_zero_through_warm_reset :
    assert property (@(posedge clk) !rst_n && warm_rst && critical |=> cap[c] == '0);

    cap_below_trip_level :
    assert property (@(posedge clk) disable iff (!rst_n) trip[c] |-> cap[c] <= trip_level_prev);

    cap_below_hot_level :
    assert property (@(posedge clk) disable iff (!rst_n) ext_hot |-> cap[c] <= hot_level_prev);

    // A later sample moves the state toward the sample and never past it
    filter_between :
    assert property (@(posedge clk) disable iff (!rst_n)
      temp_valid[c] && sampled[c] |=>
        (filt[c] >= filt_prev[c] && filt[c] <= target_prev[c]) ||
        (filt[c] <= filt_prev[c] && filt[c] >= target_prev[c]));

    first_sample_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      temp_valid[c] && !sampled[c] |=> filt[c] == target_prev[c]);
  end

endmodule

bind msk_thermal msk_thermal_chk #(
    .NUM_CORES(NUM_CORES)
) u_thermal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .warm_rst(warm_rst),
    .temp_code(temp_code),
    .temp_valid(temp_valid),
    .sampled(sampled_q),
    .filt(filt_q),
    .trip(trip_q),
    .trip_set(trip_set_q),
    .critical(crit_q),
    .critical_set(critical_set_q),
    .hot_sync(hot_sync),
    .hold(hold_q),
    .ext_hot(hot_q),
    .ext_hot_set(ext_hot_set_q),
    .cap(cap_q),
    .cfg(cfg)
);
