// Ramp slots of one rail

module msk_ramp_slots
  import msk_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = (1 << RAMP_CONC_W) - 1
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input logic take,
    input timer_t hold_time,
    output logic [RAMP_CONC_W-1:0] active
);

  timer_t [  NUM_SLOTS-1:0] remaining_q;
  logic   [  NUM_SLOTS-1:0] busy;
  logic   [  NUM_SLOTS-1:0] first_free;
  logic   [  NUM_SLOTS-1:0] busy_next;
  logic   [RAMP_CONC_W-1:0] busy_count;
  logic   [RAMP_CONC_W-1:0] active_q;

  // Lowest free slot
  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int j = 0; j < NUM_SLOTS; j++) begin
      busy[j] = remaining_q[j] != '0;
      first_free[j] = !busy[j] && !passed;
      passed = passed || !busy[j];
    end
  end

  // Count down, a new grant loads the hold time
  // A reset of the block alone fills every slot for the longest hold, because
  // a wake granted just before it may still draw inrush current.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q <= warm_rst ? '1 : '0;
    end else begin
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if (take && first_free[j]) begin
          remaining_q[j] <= hold_time;
        end else if (busy[j]) begin
          remaining_q[j] <= remaining_q[j] - 1'b1;
        end
      end
    end
  end

  // Count the slots in use next cycle
  always_comb begin
    for (int j = 0; j < NUM_SLOTS; j++) begin
      if (take && first_free[j]) begin
        busy_next[j] = hold_time != '0;
      end else begin
        busy_next[j] = |remaining_q[j][TIMER_W-1:1];
      end
    end
  end

  msk_ramp_count #(
      .NUM_BITS(NUM_SLOTS),
      .WIDTH(RAMP_CONC_W)
  ) u_count (
      .bits (busy_next),
      .count(busy_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= warm_rst ? RAMP_CONC_W'(NUM_SLOTS) : '0;
    end else begin
      active_q <= busy_count;
    end
  end

  assign active = active_q;

endmodule
