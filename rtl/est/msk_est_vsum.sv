// Rail voltage sums

module msk_est_vsum
  import msk_pkg::*;
#(
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic window_close,
    input vrail_t [NUM_RAILS-1:0] vforce,

    output logic vavg_done,
    output vrail_t [NUM_RAILS-1:0] vavg,
    output scale_t [NUM_RAILS-1:0] scale
);

  localparam int unsigned VSUM_W = VRAIL_W + WINDOW_W;
  localparam int unsigned SQUARE_W = 2 * VRAIL_W;
  localparam int unsigned V2SUM_W = SQUARE_W + WINDOW_W;

  logic close_d1;
  logic close_d2;
  vrail_t [NUM_RAILS-1:0] vforce_q;
  logic [NUM_RAILS-1:0][VRAIL_W-1:0][SQUARE_W-1:0] square_rows;
  logic [NUM_RAILS-1:0][SQUARE_W-1:0] square_sum_row;
  logic [NUM_RAILS-1:0][SQUARE_W-1:0] square_carry_row;
  logic [NUM_RAILS-1:0][SQUARE_W-1:0] square_sum_q;
  logic [NUM_RAILS-1:0][SQUARE_W-1:0] square_carry_q;
  logic [NUM_RAILS-1:0][V2SUM_W-1:0] v2sum_sum_row;
  logic [NUM_RAILS-1:0][V2SUM_W-1:0] v2sum_carry_row;
  logic [NUM_RAILS-1:0][VSUM_W-1:0] vsum_acc;
  logic [NUM_RAILS-1:0][VSUM_W-1:0] vsum_next;
  logic [NUM_RAILS-1:0][V2SUM_W-1:0] v2sum_acc;
  logic [NUM_RAILS-1:0][V2SUM_W-1:0] v2sum_next;

  // Delay the window boundary with the data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_d1  <= 1'b0;
      close_d2  <= 1'b0;
      vavg_done <= 1'b0;
    end else begin
      close_d1  <= window_close;
      close_d2  <= close_d1;
      vavg_done <= close_d1;
    end
  end

  // Register and square the voltage in force
  // The square is kept as a sum and a carry row, and both stages start from
  // zero so that the first window after reset counts only its own 256 cycles.
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int j = 0; j < VRAIL_W; j++) begin
        square_rows[r][j] = vforce_q[r][j] ? SQUARE_W'(vforce_q[r]) << j : '0;
      end
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_square_tree
    msk_csa_tree #(
        .ROWS (VRAIL_W),
        .WIDTH(SQUARE_W)
    ) u_tree (
        .rows (square_rows[r]),
        .sum  (square_sum_row[r]),
        .carry(square_carry_row[r])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vforce_q <= '0;
      square_sum_q <= '0;
      square_carry_q <= '0;
    end else begin
      vforce_q <= vforce;
      square_sum_q <= square_sum_row;
      square_carry_q <= square_carry_row;
    end
  end

  // Add this cycle's terms
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      vsum_next[r] = vsum_acc[r] + VSUM_W'(vforce_q[r]);
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_square_add
    msk_csa_tree #(
        .ROWS (3),
        .WIDTH(V2SUM_W)
    ) u_tree (
        .rows ({v2sum_acc[r], V2SUM_W'(square_sum_q[r]), V2SUM_W'(square_carry_q[r])}),
        .sum  (v2sum_sum_row[r]),
        .carry(v2sum_carry_row[r])
    );

    msk_est_split_add #(
        .WIDTH(V2SUM_W)
    ) u_add (
        .left (v2sum_sum_row[r]),
        .right(v2sum_carry_row[r]),
        .sum  (v2sum_next[r])
    );
  end

  // Accumulate one cycle behind the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vsum_acc <= '0;
    end else if (close_d1) begin
      vsum_acc <= '0;
    end else begin
      vsum_acc <= vsum_next;
    end
  end

  // Accumulate squares two cycles behind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v2sum_acc <= '0;
    end else if (close_d2) begin
      v2sum_acc <= '0;
    end else begin
      v2sum_acc <= v2sum_next;
    end
  end

  // Keep the window averages
  // The sum of squares stays below 2^40, so its top 16 bits never need the
  // saturation of the scale.
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (close_d1) begin
        vavg[r] <= vsum_next[r][VSUM_W-1-:VRAIL_W];
      end
      if (close_d2) begin
        scale[r] <= v2sum_next[r][V2SUM_W-1-:SCALE_W];
      end
    end
  end

endmodule
