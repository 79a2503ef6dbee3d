// Energy lane of one rail

module msk_tel_lane
  import msk_pkg::*;
#(
    parameter int unsigned PER_RAIL = 8,
    parameter int unsigned SCALE_WIDTH = TEL_SCALE_W,
    parameter int unsigned COUNTER_W = ENERGY_W + ENERGY_FRAC_W,
    localparam int unsigned SLOT_W = $clog2(PER_RAIL)
) (
    input logic clk,
    input logic rst_n,

    // One core of the rail per cycle
    input logic feed,
    input logic [SLOT_W-1:0] feed_slot,
    input power_t [PER_RAIL-1:0] power,
    input logic [SCALE_WIDTH-1:0] scale,
    input logic [PER_RAIL-1:0][COUNTER_W-1:0] energy,

    // Core counter plus its increment
    output logic done,
    output logic [SLOT_W-1:0] done_slot,
    output logic [COUNTER_W-1:0] done_energy,

    // Rail increment so far, carry-save
    output logic [COUNTER_W-1:0] increment_sum,
    output logic [COUNTER_W-1:0] increment_carry
);

  // Split power into 12-bit and scale into 8-bit parts, because the
  // synthesized multipliers ripple and a wider product misses the cycle.
  localparam int unsigned POWER_PART_W = 12;
  localparam int unsigned SCALE_PART_W = 8;
  localparam int unsigned POWER_PARTS = (POWER_W + POWER_PART_W - 1) / POWER_PART_W;
  localparam int unsigned SCALE_PARTS = (SCALE_WIDTH + SCALE_PART_W - 1) / SCALE_PART_W;
  localparam int unsigned PRODUCTS = POWER_PARTS * SCALE_PARTS;
  localparam int unsigned PRODUCT_W = POWER_PART_W + SCALE_PART_W;

  // Select the core
  power_t power_q;
  logic select_valid_q;
  logic [SLOT_W-1:0] select_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_q <= '0;
      select_valid_q <= 1'b0;
      select_slot_q <= '0;
    end else begin
      select_valid_q <= feed;
      if (feed) begin
        power_q <= power[feed_slot];
        select_slot_q <= feed_slot;
      end
    end
  end

  // Multiply parts of power and scale
  // Each product is left as a sum and a carry row, which add up to it
  // exactly because it fits in PRODUCT_W bits, so no adder runs in this stage.
  logic [POWER_PARTS*POWER_PART_W-1:0] power_wide;
  logic [SCALE_PARTS*SCALE_PART_W-1:0] scale_wide;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] product_sum;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] product_carry;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] product_sum_q;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] product_carry_q;
  logic multiply_valid_q;
  logic [SLOT_W-1:0] multiply_slot_q;

  assign power_wide = (POWER_PARTS * POWER_PART_W)'(power_q);
  assign scale_wide = (SCALE_PARTS * SCALE_PART_W)'(scale);

  for (genvar i = 0; i < POWER_PARTS; i++) begin : g_power_part
    for (genvar j = 0; j < SCALE_PARTS; j++) begin : g_scale_part
      logic [SCALE_PART_W-1:0][PRODUCT_W-1:0] partial;

      for (genvar k = 0; k < SCALE_PART_W; k++) begin : g_partial
        assign partial[k] = PRODUCT_W'(power_wide[i*POWER_PART_W+:POWER_PART_W] &
            {POWER_PART_W{scale_wide[j*SCALE_PART_W+k]}}) << k;
      end

      msk_csa_tree #(
          .ROWS (SCALE_PART_W),
          .WIDTH(PRODUCT_W)
      ) u_product_csa (
          .rows (partial),
          .sum  (product_sum[i*SCALE_PARTS+j]),
          .carry(product_carry[i*SCALE_PARTS+j])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_sum_q <= '0;
      product_carry_q <= '0;
      multiply_valid_q <= 1'b0;
      multiply_slot_q <= '0;
    end else begin
      multiply_valid_q <= select_valid_q;
      if (select_valid_q) begin
        product_sum_q   <= product_sum;
        product_carry_q <= product_carry;
        multiply_slot_q <= select_slot_q;
      end
    end
  end

  // Line the product rows up at their weights
  logic [2*PRODUCTS-1:0][COUNTER_W-1:0] product_rows;

  always_comb begin
    for (int i = 0; i < POWER_PARTS; i++) begin
      for (int j = 0; j < SCALE_PARTS; j++) begin
        product_rows[i*SCALE_PARTS+j] = COUNTER_W'(product_sum_q[i*SCALE_PARTS+j]) <<
            (POWER_PART_W * i + SCALE_PART_W * j);
        product_rows[PRODUCTS+i*SCALE_PARTS+j] = COUNTER_W'(product_carry_q[i*SCALE_PARTS+j]) <<
            (POWER_PART_W * i + SCALE_PART_W * j);
      end
    end
  end

  // Compress the products with the core counter
  logic [COUNTER_W-1:0] core_sum;
  logic [COUNTER_W-1:0] core_carry;
  logic [COUNTER_W-1:0] core_sum_q;
  logic [COUNTER_W-1:0] core_carry_q;
  logic compress_valid_q;
  logic [SLOT_W-1:0] compress_slot_q;

  msk_csa_tree #(
      .ROWS (2 * PRODUCTS + 1),
      .WIDTH(COUNTER_W)
  ) u_core_csa (
      .rows ({product_rows, energy[multiply_slot_q]}),
      .sum  (core_sum),
      .carry(core_carry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_sum_q <= '0;
      core_carry_q <= '0;
      compress_valid_q <= 1'b0;
      compress_slot_q <= '0;
    end else begin
      compress_valid_q <= multiply_valid_q;
      if (multiply_valid_q) begin
        core_sum_q <= core_sum;
        core_carry_q <= core_carry;
        compress_slot_q <= multiply_slot_q;
      end
    end
  end

  // Gather the rail increment, starting afresh with the first core
  logic first;
  logic [COUNTER_W-1:0] rail_sum_before;
  logic [COUNTER_W-1:0] rail_carry_before;
  logic [COUNTER_W-1:0] rail_sum;
  logic [COUNTER_W-1:0] rail_carry;
  logic [COUNTER_W-1:0] rail_sum_q;
  logic [COUNTER_W-1:0] rail_carry_q;

  assign first = multiply_slot_q == '0;
  assign rail_sum_before = first ? '0 : rail_sum_q;
  assign rail_carry_before = first ? '0 : rail_carry_q;

  msk_csa_tree #(
      .ROWS (2 * PRODUCTS + 2),
      .WIDTH(COUNTER_W)
  ) u_rail_csa (
      .rows ({product_rows, rail_sum_before, rail_carry_before}),
      .sum  (rail_sum),
      .carry(rail_carry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_sum_q   <= '0;
      rail_carry_q <= '0;
    end else if (multiply_valid_q) begin
      rail_sum_q   <= rail_sum;
      rail_carry_q <= rail_carry;
    end
  end

  assign increment_sum   = rail_sum_q;
  assign increment_carry = rail_carry_q;

  // Resolve the core's new count over two cycles
  logic add_valid_q;
  logic [SLOT_W-1:0] add_slot_q;

  msk_tel_split_add #(
      .WIDTH(COUNTER_W)
  ) u_core_add (
      .clk(clk),
      .rst_n(rst_n),
      .enable(compress_valid_q),
      .sum_row(core_sum_q),
      .carry_row(core_carry_q),
      .result(done_energy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      add_slot_q  <= '0;
    end else begin
      add_valid_q <= compress_valid_q;
      if (compress_valid_q) add_slot_q <= compress_slot_q;
    end
  end

  assign done = add_valid_q;
  assign done_slot = add_slot_q;

endmodule
