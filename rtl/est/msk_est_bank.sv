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
  rail_power_t [NUM_RAILS-1:0] rail_power_sum;
  rail_current_t [NUM_RAILS-1:0] rail_current_sum;
  pkg_power_t pkg_power_sum;
  logic [RAIL_IDX_W-1:0] power_rail;
  logic [RAIL_IDX_W-1:0] current_rail;
  logic commit;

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

  // Sum per rail and package
  always_ff @(posedge clk) begin
    if (window_close) begin
      rail_power_sum   <= '0;
      rail_current_sum <= '0;
      pkg_power_sum    <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (power_valid && power_rail == RAIL_IDX_W'(r)) begin
          rail_power_sum[r] <= rail_power_sum[r] + RAIL_POWER_W'(power_in);
        end
        if (current_valid && current_rail == RAIL_IDX_W'(r)) begin
          rail_current_sum[r] <= rail_current_sum[r] + RAIL_CURRENT_W'(current_in);
        end
      end
      if (power_valid) begin
        pkg_power_sum <= pkg_power_sum + PKG_POWER_W'(power_in);
      end
    end
  end

  // Commit one cycle after the last current
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit      <= 1'b0;
      window_done <= 1'b0;
    end else begin
      commit      <= current_valid && current_last;
      window_done <= commit;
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
