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

  // Count the slots in use next cycle, with and without a grant
  // Both counts are formed ahead of take and picked by it, because take
  // arrives late from the grant pick.
  logic [NUM_SLOTS-1:0] busy_kept;
  logic [NUM_SLOTS-1:0] busy_taken;
  logic [RAMP_CONC_W-1:0] count_kept;
  logic [RAMP_CONC_W-1:0] count_taken;

  always_comb begin
    for (int j = 0; j < NUM_SLOTS; j++) begin
      busy_kept[j] = |remaining_q[j][TIMER_W-1:1];
      busy_taken[j] = first_free[j] ? hold_time != '0 : busy_kept[j];
    end
  end

  msk_ramp_count #(
      .NUM_BITS(NUM_SLOTS),
      .WIDTH(RAMP_CONC_W)
  ) u_count_kept (
      .bits (busy_kept),
      .count(count_kept)
  );

  msk_ramp_count #(
      .NUM_BITS(NUM_SLOTS),
      .WIDTH(RAMP_CONC_W)
  ) u_count_taken (
      .bits (busy_taken),
      .count(count_taken)
  );

  assign busy_count = take ? count_taken : count_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= warm_rst ? RAMP_CONC_W'(NUM_SLOTS) : '0;
    end else begin
      active_q <= busy_count;
    end
  end

  assign active = active_q;

endmodule
