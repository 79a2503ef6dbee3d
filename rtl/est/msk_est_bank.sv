// Estimate result bank

module msk_est_bank
  import msk_pkg::*;
#(
    parameter  int unsigned NUM_CORES  = 64,
    parameter  int unsigned NUM_RAILS  = 8,
    localparam int unsigned CORE_IDX_W = $clog2(NUM_CORES)
) (
    input logic clk,
    input logic rst_n,

    input logic window_close,

    input logic activity_valid,
    input logic [CORE_IDX_W-1:0] activity_core,
    input activity_t activity_in,

    input logic unit_valid,
    input logic [CORE_IDX_W-1:0] unit_core,
    input activity_t unit_in,

    input logic leak_valid,
    input logic [CORE_IDX_W-1:0] leak_core,
    input power_t leak_in,

    input logic power_valid,
    input logic [CORE_IDX_W-1:0] power_core,
    input power_t power_in,

    input logic current_valid,
    input logic current_last,
    input logic [CORE_IDX_W-1:0] current_core,
    input current_t current_in,

    input level_t [NUM_CORES-1:0] level_snap,
    input freq_t [NUM_CORES-1:0] favg_snap,
    input logic [NUM_CORES-1:0][POWERED_W-1:0] powered_snap,
    input vrail_t [NUM_RAILS-1:0] vavg,
    input scale_t [NUM_RAILS-1:0] scale,
    input recip_t [NUM_RAILS-1:0] recip,

    output power_t [NUM_CORES-1:0] leak_work,

    output logic window_done,
    output activity_t [NUM_CORES-1:0] activity,
    output activity_t [NUM_CORES-1:0] act_unit,
    output freq_t [NUM_CORES-1:0] favg,
    output power_t [NUM_CORES-1:0] leakage,
    output power_t [NUM_CORES-1:0] power,
    output current_t [NUM_CORES-1:0] current,
    output level_t [NUM_CORES-1:0] level,
    output logic [NUM_CORES-1:0] gated,
    output rail_power_t [NUM_RAILS-1:0] rail_power,
    output rail_current_t [NUM_RAILS-1:0] rail_current,
    output vrail_t [NUM_RAILS-1:0] rail_vavg,
    output scale_t [NUM_RAILS-1:0] rail_scale,
    output recip_t [NUM_RAILS-1:0] rail_recip,
    output pkg_power_t pkg_power
);

  localparam int unsigned RAIL_IDX_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam logic [POWERED_W-1:0] FULL_WINDOW = POWERED_W'(WINDOW_CYCLES);

  activity_t [NUM_CORES-1:0] activity_work;
  activity_t [NUM_CORES-1:0] unit_work;
  power_t [NUM_CORES-1:0] power_work;
  current_t [NUM_CORES-1:0] current_work;
  logic [RAIL_IDX_W-1:0] power_rail;
  logic [RAIL_IDX_W-1:0] current_rail;
  logic current_done;
  logic commit;

  // Carry-save sums over the cores
  rail_power_t [NUM_RAILS-1:0] rail_power_term;
  rail_power_t [NUM_RAILS-1:0] rail_power_sum_row;
  rail_power_t [NUM_RAILS-1:0] rail_power_carry_row;
  rail_power_t [NUM_RAILS-1:0] rail_power_acc_sum;
  rail_power_t [NUM_RAILS-1:0] rail_power_acc_carry;
  rail_power_t [NUM_RAILS-1:0] rail_power_total;
  rail_power_t [NUM_RAILS-1:0] rail_power_sum;
  rail_current_t [NUM_RAILS-1:0] rail_current_term;
  rail_current_t [NUM_RAILS-1:0] rail_current_sum_row;
  rail_current_t [NUM_RAILS-1:0] rail_current_carry_row;
  rail_current_t [NUM_RAILS-1:0] rail_current_acc_sum;
  rail_current_t [NUM_RAILS-1:0] rail_current_acc_carry;
  rail_current_t [NUM_RAILS-1:0] rail_current_total;
  rail_current_t [NUM_RAILS-1:0] rail_current_sum;
  pkg_power_t pkg_power_term;
  pkg_power_t pkg_power_sum_row;
  pkg_power_t pkg_power_carry_row;
  pkg_power_t pkg_power_acc_sum;
  pkg_power_t pkg_power_acc_carry;
  pkg_power_t pkg_power_total;
  pkg_power_t pkg_power_sum;

  assign power_rail   = RAIL_IDX_W'(power_core >> 3);
  assign current_rail = RAIL_IDX_W'(current_core >> 3);

  // Store per-core results as they stream
  always_ff @(posedge clk) begin
    if (activity_valid) begin
      activity_work[activity_core] <= activity_in;
    end
    if (unit_valid) begin
      unit_work[unit_core] <= unit_in;
    end
    if (leak_valid) begin
      leak_work[leak_core] <= leak_in;
    end
    if (power_valid) begin
      power_work[power_core] <= power_in;
    end
    if (current_valid) begin
      current_work[current_core] <= current_in;
    end
  end

  // Gate each result into the sums of its rail and the package
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_power_term[r] = (power_valid && power_rail == RAIL_IDX_W'(r)) ?
          RAIL_POWER_W'(power_in) : '0;
      rail_current_term[r] = (current_valid && current_rail == RAIL_IDX_W'(r)) ?
          RAIL_CURRENT_W'(current_in) : '0;
    end
    pkg_power_term = power_valid ? PKG_POWER_W'(power_in) : '0;
  end

  // Fold each result into a sum and a carry row, which need no carry chain
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_sum
    msk_csa_tree #(
        .ROWS (3),
        .WIDTH(RAIL_POWER_W)
    ) u_power_tree (
        .rows ({rail_power_term[r], rail_power_acc_carry[r], rail_power_acc_sum[r]}),
        .sum  (rail_power_sum_row[r]),
        .carry(rail_power_carry_row[r])
    );

    msk_csa_tree #(
        .ROWS (3),
        .WIDTH(RAIL_CURRENT_W)
    ) u_current_tree (
        .rows ({rail_current_term[r], rail_current_acc_carry[r], rail_current_acc_sum[r]}),
        .sum  (rail_current_sum_row[r]),
        .carry(rail_current_carry_row[r])
    );
  end

  msk_csa_tree #(
      .ROWS (3),
      .WIDTH(PKG_POWER_W)
  ) u_pkg_tree (
      .rows ({pkg_power_term, pkg_power_acc_carry, pkg_power_acc_sum}),
      .sum  (pkg_power_sum_row),
      .carry(pkg_power_carry_row)
  );

  always_ff @(posedge clk) begin
    if (window_close) begin
      rail_power_acc_sum     <= '0;
      rail_power_acc_carry   <= '0;
      rail_current_acc_sum   <= '0;
      rail_current_acc_carry <= '0;
      pkg_power_acc_sum      <= '0;
      pkg_power_acc_carry    <= '0;
    end else begin
      rail_power_acc_sum     <= rail_power_sum_row;
      rail_power_acc_carry   <= rail_power_carry_row;
      rail_current_acc_sum   <= rail_current_sum_row;
      rail_current_acc_carry <= rail_current_carry_row;
      pkg_power_acc_sum      <= pkg_power_sum_row;
      pkg_power_acc_carry    <= pkg_power_carry_row;
    end
  end

  // Resolve the rows one cycle behind
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_total
    msk_est_split_add #(
        .WIDTH(RAIL_POWER_W)
    ) u_power_add (
        .left (rail_power_acc_sum[r]),
        .right(rail_power_acc_carry[r]),
        .sum  (rail_power_total[r])
    );

    msk_est_split_add #(
        .WIDTH(RAIL_CURRENT_W)
    ) u_current_add (
        .left (rail_current_acc_sum[r]),
        .right(rail_current_acc_carry[r]),
        .sum  (rail_current_total[r])
    );
  end

  msk_est_split_add #(
      .WIDTH(PKG_POWER_W)
  ) u_pkg_add (
      .left (pkg_power_acc_sum),
      .right(pkg_power_acc_carry),
      .sum  (pkg_power_total)
  );

  always_ff @(posedge clk) begin
    rail_power_sum   <= rail_power_total;
    rail_current_sum <= rail_current_total;
    pkg_power_sum    <= pkg_power_total;
  end

  // Commit once the last current has passed the final add
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_done <= 1'b0;
      commit       <= 1'b0;
      window_done  <= 1'b0;
    end else begin
      current_done <= current_valid && current_last;
      commit       <= current_done;
      window_done  <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      activity     <= '0;
      act_unit     <= '0;
      favg         <= '0;
      leakage      <= '0;
      power        <= '0;
      current      <= '0;
      level        <= '0;
      gated        <= '0;
      rail_power   <= '0;
      rail_current <= '0;
      rail_vavg    <= '0;
      rail_scale   <= '0;
      rail_recip   <= '0;
      pkg_power    <= '0;
    end else if (commit) begin
      activity <= activity_work;
      act_unit <= unit_work;
      favg     <= favg_snap;
      leakage  <= leak_work;
      power    <= power_work;
      current  <= current_work;
      level    <= level_snap;
      for (int c = 0; c < NUM_CORES; c++) begin
        gated[c] <= powered_snap[c] != FULL_WINDOW;
      end
      rail_power   <= rail_power_sum;
      rail_current <= rail_current_sum;
      rail_vavg    <= vavg;
      rail_scale   <= scale;
      rail_recip   <= recip;
      pkg_power    <= pkg_power_sum;
    end
  end

endmodule
