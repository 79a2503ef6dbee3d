// Power estimator checks

module msk_power_estimator_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned DONE_LATENCY_MAX = 160
) (
    input logic clk,
    input logic rst_n,

    input logic window_close,
    input logic window_done,

    input logic step_active,
    input logic hold_valid,
    input logic serial_busy,
    input logic [NUM_RAILS-1:0] recip_busy,
    input logic recip_read,
    input logic [NUM_CORES-1:0] unit_recip_busy,
    input logic unit_recip_read,
    input logic leak_valid,
    input logic [$clog2(NUM_CORES)-1:0] leak_core,
    input logic leak_read,
    input logic [$clog2(NUM_CORES)-1:0] leak_read_core,

    input activity_t [NUM_CORES-1:0] activity,
    input activity_t [NUM_CORES-1:0] act_unit,
    input freq_t [NUM_CORES-1:0] favg,
    input power_t [NUM_CORES-1:0] leakage,
    input power_t [NUM_CORES-1:0] power,
    input current_t [NUM_CORES-1:0] current,
    input level_t [NUM_CORES-1:0] level,
    input logic [NUM_CORES-1:0] gated,
    input rail_power_t [NUM_RAILS-1:0] rail_power,
    input rail_current_t [NUM_RAILS-1:0] rail_current,
    input vrail_t [NUM_RAILS-1:0] rail_vavg,
    input scale_t [NUM_RAILS-1:0] rail_scale,
    input recip_t [NUM_RAILS-1:0] rail_recip,
    input pkg_power_t pkg_power
);

  localparam int unsigned AGE_W = 16;

  logic seen_close;
  logic pending;
  logic [AGE_W-1:0] close_age;
  logic [AGE_W-1:0] done_age;
  logic recip_ready;
  logic [NUM_RAILS-1:0] recip_busy_q;
  logic unit_recip_ready;
  logic [NUM_CORES-1:0] unit_recip_busy_q;
  logic [NUM_CORES-1:0] leak_ready;
  logic out_of_reset;

  // Skip the first cycle after reset, whose past values predate the reset
  always_ff @(posedge clk) begin
    out_of_reset <= rst_n;
  end

  // Track the open estimate and the window period
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_close <= 1'b0;
      pending    <= 1'b0;
      close_age  <= '0;
      done_age   <= '0;
    end else begin
      if (window_close) begin
        seen_close <= 1'b1;
        pending    <= 1'b1;
        close_age  <= AGE_W'(1);
      end else if (close_age != '1) begin
        close_age <= close_age + AGE_W'(1);
      end
      if (window_done) begin
        pending <= 1'b0;
      end
      if (window_close) begin
        done_age <= AGE_W'(1);
      end else if (pending && !window_done) begin
        done_age <= done_age + AGE_W'(1);
      end
    end
  end

  // Window period
  a_close_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_close && seen_close |-> close_age == AGE_W'(WINDOW_CYCLES))
  else $error("window_close not %0d cycles after the previous one", WINDOW_CYCLES);

  // One commit per window, in time
  a_done_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |-> pending)
  else $error("window_done without an open estimate");

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending && !window_done |-> done_age < AGE_W'(DONE_LATENCY_MAX))
  else $error("no window_done within %0d cycles of window_close", DONE_LATENCY_MAX);

  a_done_before_next_close :
  assert property (@(posedge clk) disable iff (!rst_n) window_close |-> !pending)
  else $error("window closed before the previous estimate was committed");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |=> !window_done)
  else $error("window_done longer than one cycle");

  // Bank holds between commits
  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !window_done |-> $stable(
      activity
  ) && $stable(
      act_unit
  ) && $stable(
      favg
  ) && $stable(
      leakage
  ) && $stable(
      power
  ) && $stable(
      current
  ) && $stable(
      level
  ) && $stable(
      gated
  ) && $stable(
      rail_power
  ) && $stable(
      rail_current
  ) && $stable(
      rail_vavg
  ) && $stable(
      rail_scale
  ) && $stable(
      rail_recip
  ) && $stable(
      pkg_power
  ))
  else $error("result bank changed without window_done");

  // Lanes and hand-over
  a_lane_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !serial_busy)
  else $error("lane result overwritten before it was passed on");

  a_lanes_done :
  assert property (@(posedge clk) disable iff (!rst_n) window_close |-> !step_active)
  else $error("snapshot reloaded while the lanes still read it");

  // Track this window's reciprocals and leakage
  always_ff @(posedge clk) begin
    if (!rst_n || window_close) begin
      recip_ready <= 1'b0;
      unit_recip_ready <= 1'b0;
      leak_ready <= '0;
    end else begin
      if (recip_busy_q != '0 && recip_busy == '0) begin
        recip_ready <= 1'b1;
      end
      if (unit_recip_busy_q != '0 && unit_recip_busy == '0) begin
        unit_recip_ready <= 1'b1;
      end
      if (leak_valid) begin
        leak_ready[leak_core] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recip_busy_q <= '0;
      unit_recip_busy_q <= '0;
    end else begin
      recip_busy_q <= recip_busy;
      unit_recip_busy_q <= unit_recip_busy;
    end
  end

  // Terms ready before the core pipeline reads them
  a_recip_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    recip_read |-> recip_ready || (recip_busy_q != '0 && recip_busy == '0))
  else $error("reciprocal read before the divider finished");

  a_unit_recip_ready :
  assert property (@(posedge clk) disable iff (!rst_n) unit_recip_read |-> unit_recip_ready)
  else $error("frequency reciprocal read before the divider finished");

  a_leak_ready :
  assert property (@(posedge clk) disable iff (!rst_n) leak_read |-> leak_ready[leak_read_core])
  else $error("leakage of core %0d read before it was computed", leak_read_core);

endmodule

bind msk_power_estimator msk_power_estimator_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .window_close(window_close),
    .window_done(window_done),
    .step_active(step_active),
    .hold_valid(hold_valid),
    .serial_busy(serial_busy),
    .recip_busy(recip_busy),
    .recip_read(u_core_pipe.valid_pipe[4]),
    .unit_recip_busy(unit_recip_busy),
    .unit_recip_read(u_core_pipe.in_valid),
    .leak_valid(leak_valid),
    .leak_core(leak_core),
    .leak_read(u_core_pipe.valid_pipe[2]),
    .leak_read_core(u_core_pipe.core_pipe[2]),
    .activity(bank_activity),
    .act_unit(bank_act_unit),
    .favg(bank_favg),
    .leakage(bank_leakage),
    .power(bank_power),
    .current(bank_current),
    .level(bank_level),
    .gated(bank_gated),
    .rail_power(bank_rail_power),
    .rail_current(bank_rail_current),
    .rail_vavg(bank_rail_vavg),
    .rail_scale(bank_rail_scale),
    .rail_recip(bank_rail_recip),
    .pkg_power(bank_pkg_power)
);
