// Thermal manager

module msk_thermal
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input temp_t [NUM_CORES-1:0] temp_code,
    input logic [NUM_CORES-1:0] temp_valid,
    input logic ext_hot_async,
    output logic crit_shutdown,
    msk_cfg_if.therm cfg,
    msk_temp_if.thermal temp,
    msk_cap_if.source cap,
    msk_status_if.therm status
);

  localparam int unsigned FILT_W = TEMP_W + TEMP_FILT_FRAC;

  logic [NUM_CORES-1:0][FILT_W-1:0] filt_q;
  logic [NUM_CORES-1:0][FILT_W-1:0] filt_next;
  logic [NUM_CORES-1:0] sampled_q;
  temp_t [NUM_CORES-1:0] filt_temp;

  logic [NUM_CORES-1:0] trip_now;
  logic [NUM_CORES-1:0] trip_q;
  logic [NUM_CORES-1:0] trip_set_q;

  logic [NUM_CORES-1:0] crit_hit;
  logic crit_q;
  logic critical_set_q;
  logic cold_reset;

  logic hot_sync;
  timer_t hold_q;
  logic hot_active;
  logic hot_q;
  logic ext_hot_set_q;

  level_t [NUM_CORES-1:0] cap_q;

  // Parallel-prefix adder, written out in gates, because the synthesized
  // adders ripple and the shift in front leaves too little of the cycle for
  // an 18-bit ripple
  function automatic logic [FILT_W-1:0] prefix_add(input logic [FILT_W-1:0] left,
                                                   input logic [FILT_W-1:0] right,
                                                   input logic carry_in);
    logic [FILT_W-1:0] half_sum;
    logic [FILT_W-1:0] generate_bits;
    logic [FILT_W-1:0] propagate_bits;
    half_sum = left ^ right;
    generate_bits = left & right;
    propagate_bits = half_sum;

    // Take the carry in as a generate of bit 0
    generate_bits[0] = generate_bits[0] || (propagate_bits[0] && carry_in);

    // Combine spans of 1, 2, 4, 8 and 16 bits, upper bits first
    for (int unsigned span = 1; span < FILT_W; span *= 2) begin
      for (int unsigned index = FILT_W - 1; index >= span; index--) begin
        generate_bits[index] = generate_bits[index] ||
            (propagate_bits[index] && generate_bits[index-span]);
        propagate_bits[index] = propagate_bits[index] && propagate_bits[index-span];
      end
    end

    // Sum bit i takes the carry out of bits i-1 down to 0
    return half_sum ^ {generate_bits[FILT_W-2:0], carry_in};
  endfunction

  // Filter update
  // Because x << 8 is a multiple of 2^k, y + ((X - y) >>> k) equals
  // (x << (8 - k)) + y - ceil(y / 2^k), which needs no shift after the adder.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [FILT_W-1:0] target;
      logic [FILT_W-1:0] scaled_target;
      logic [FILT_W-1:0] inverted_state;
      logic [FILT_W-1:0] remainder_mask;
      logic [FILT_W-1:0] row_sum;
      logic [FILT_W-2:0] majority;
      logic round_up;
      target = {temp_code[c], {TEMP_FILT_FRAC{1'b0}}};
      scaled_target = target >> cfg.filt_shift;
      inverted_state = ~(filt_q[c] >> cfg.filt_shift);
      remainder_mask = ~({FILT_W{1'b1}} << cfg.filt_shift);
      round_up = |(filt_q[c] & remainder_mask);

      // Reduce three rows to two, the rounding bit goes in as the carry
      row_sum = scaled_target ^ filt_q[c] ^ inverted_state;
      majority = (FILT_W - 1)'((scaled_target & filt_q[c]) | (scaled_target & inverted_state) |
                               (filt_q[c] & inverted_state));
      if (!sampled_q[c]) begin
        filt_next[c] = target;
      end else begin
        filt_next[c] = prefix_add(row_sum, {majority, 1'b0}, !round_up);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filt_q <= '0;
      sampled_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (temp_valid[c]) begin
          filt_q[c] <= filt_next[c];
          sampled_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      filt_temp[c] = filt_q[c][FILT_W-1:TEMP_FILT_FRAC];
    end
  end

  // Trip compare
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      trip_now[c] = filt_temp[c] >= cfg.trip_limit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trip_q <= '0;
      trip_set_q <= '0;
    end else begin
      trip_q <= trip_now;
      trip_set_q <= trip_now & ~trip_q;
    end
  end

  // Critical shutdown
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      crit_hit[c] = temp_valid[c] && (temp_code[c] >= cfg.crit_limit);
    end
  end

  // Only a power-on reset clears the latch, because the die temperature outlasts a reset of the
  // block alone. No reset cycle takes a sample.
  assign cold_reset = !rst_n && !warm_rst;

  always_ff @(posedge clk) begin
    if (cold_reset) begin
      crit_q <= 1'b0;
      critical_set_q <= 1'b0;
    end else if (!rst_n) begin
      critical_set_q <= 1'b0;
    end else begin
      crit_q <= crit_q | (|crit_hit);
      critical_set_q <= (|crit_hit) & ~crit_q;
    end
  end

  // External hot
  msk_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_hot_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(ext_hot_async),
      .q(hot_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (hot_sync) begin
      hold_q <= cfg.hot_hold;
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign hot_active = hot_sync || (hold_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot_q <= 1'b0;
      ext_hot_set_q <= 1'b0;
    end else begin
      hot_q <= hot_active;
      ext_hot_set_q <= hot_active & ~hot_q;
    end
  end

  // Level caps, 0 through a reset of the block alone that keeps the shutdown
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_q <= {NUM_CORES{(crit_q && !cold_reset) ? level_t'(0) : level_t'(TOP_LEVEL)}};
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        level_t trip_cap;
        level_t hot_cap;
        trip_cap = trip_now[c] ? cfg.trip_level : level_t'(TOP_LEVEL);
        hot_cap  = hot_active ? cfg.hot_level : level_t'(TOP_LEVEL);
        if (crit_q) begin
          cap_q[c] <= '0;
        end else if (trip_cap < hot_cap) begin
          cap_q[c] <= trip_cap;
        end else begin
          cap_q[c] <= hot_cap;
        end
      end
    end
  end

  // Outputs
  assign temp.temp = filt_temp;
  assign temp.trip = trip_q;
  assign temp.ext_hot = hot_q;
  assign temp.critical = crit_q;
  assign crit_shutdown = crit_q;
  assign cap.cap = cap_q;
  assign status.trip_set = trip_set_q;
  assign status.critical_set = critical_set_q;
  assign status.ext_hot_set = ext_hot_set_q;

endmodule
