// Leakage interpolation

module msk_est_leakage
  import msk_pkg::*;
#(
    parameter  int unsigned NUM_CORES  = 64,
    parameter  int unsigned NUM_RAILS  = 8,
    localparam int unsigned CORE_IDX_W = $clog2(NUM_CORES)
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input vrail_t [NUM_RAILS-1:0] vavg,
    input temp_t [NUM_CORES-1:0] temp,
    input logic [NUM_CORES-1:0][POWERED_W-1:0] powered,
    input leak_t [LEAK_ENTRIES-1:0] grid,
    input logic [RET_FRAC_W-1:0] ret_frac,

    output logic leak_valid,
    output logic [CORE_IDX_W-1:0] leak_core,
    output power_t leak
);

  localparam int unsigned RAIL_IDX_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);
  localparam int unsigned NUM_STAGES = 10;
  localparam int unsigned VL_W = LEAK_VFRAC_W + 3;
  localparam int unsigned GRID_IDX_W = $clog2(LEAK_ENTRIES);
  localparam int unsigned GRID_SLOTS = 1 << GRID_IDX_W;
  localparam int unsigned DIFF_W = LEAK_W + 1;
  localparam int unsigned VSUM_W = DIFF_W + LEAK_VFRAC_W + 2;
  localparam int unsigned TPROD_W = DIFF_W + LEAK_TFRAC_W + 1;
  localparam int unsigned RETAINED_W = POWERED_W + RET_FRAC_W;
  localparam int unsigned WEIGHTED_W = LEAK_W + POWERED_W;
  localparam int unsigned LEAK_SHIFT = 4;
  localparam vrail_t VBASE = VRAIL_W'(LEAK_VBASE);
  localparam vrail_t VTOP = VRAIL_W'(LEAK_VTOP);
  localparam logic [POWERED_W-1:0] FULL_WINDOW = POWERED_W'(WINDOW_CYCLES);

  // Issue counter and stage control
  logic issue_active;
  logic [CORE_IDX_W-1:0] issue_count;
  logic [CORE_IDX_W-1:0] issue_core;
  logic [NUM_STAGES-1:0] valid_pipe;
  logic [NUM_STAGES-1:0][CORE_IDX_W-1:0] core_pipe;

  // Stage data
  vrail_t issue_voltage;
  logic [VL_W-1:0] a_vl;
  temp_t a_temp;
  logic [POWERED_W-1:0] a_powered;

  logic [GRID_IDX_W-1:0] b_index;
  logic [LEAK_VFRAC_W-1:0] b_vf;
  logic [LEAK_TFRAC_W-1:0] b_tf;
  logic [POWERED_W-1:0] b_powered;
  logic [POWERED_W-1:0] b_gated;

  leak_t [GRID_SLOTS-1:0] grid_slots;
  leak_t c_l00;
  leak_t c_l01;
  leak_t c_l10;
  leak_t c_l11;
  logic [LEAK_VFRAC_W-1:0] c_vf;
  logic [LEAK_TFRAC_W-1:0] c_tf;
  logic [POWERED_W-1:0] c_powered;
  logic [POWERED_W-1:0] c_retained;

  logic signed [DIFF_W-1:0] d_l00;
  logic signed [DIFF_W-1:0] d_l01;
  logic signed [DIFF_W-1:0] d_dv0;
  logic signed [DIFF_W-1:0] d_dv1;
  (* keep *) logic [LEAK_VFRAC_W-1:0] d_vf[2];
  logic [LEAK_TFRAC_W-1:0] d_tf;
  logic [POWERED_W-1:0] d_weight;

  logic [VSUM_W-1:0] e_la_sum;
  logic [VSUM_W-1:0] e_la_carry;
  logic [VSUM_W-1:0] e_lb_sum;
  logic [VSUM_W-1:0] e_lb_carry;
  logic [LEAK_TFRAC_W-1:0] e_tf;
  logic [POWERED_W-1:0] e_weight;

  logic signed [DIFF_W-1:0] f_la;
  logic signed [DIFF_W-1:0] f_lb;
  logic [LEAK_TFRAC_W-1:0] f_tf;
  logic [POWERED_W-1:0] f_weight;

  logic signed [DIFF_W-1:0] g_la;
  logic [TPROD_W-1:0] g_mt_sum;
  logic [TPROD_W-1:0] g_mt_carry;
  logic [POWERED_W-1:0] g_weight;

  logic signed [DIFF_W-1:0] h_la;
  logic signed [TPROD_W-1:0] h_mt;
  logic [POWERED_W-1:0] h_weight;

  logic [WEIGHTED_W-1:0] i_sum;
  logic [WEIGHTED_W-1:0] i_carry;

  logic [WEIGHTED_W-1:0] j_weighted;

  // Issue the cores lane first, in the order the lanes finish them, so that
  // each core's leakage is ready before the core pipeline reads it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_count  <= '0;
    end else if (start) begin
      issue_active <= 1'b1;
      issue_count  <= '0;
    end else if (issue_active) begin
      issue_active <= issue_count != CORE_IDX_W'(NUM_CORES - 1);
      issue_count  <= issue_count + CORE_IDX_W'(1);
    end
  end

  assign issue_core = {issue_count[LANE_IDX_W-1:0], issue_count[CORE_IDX_W-1:LANE_IDX_W]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      core_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[NUM_STAGES-2:0], issue_active};
      core_pipe  <= {core_pipe[NUM_STAGES-2:0], issue_core};
    end
  end

  assign leak_valid = valid_pipe[NUM_STAGES-1];
  assign leak_core = core_pipe[NUM_STAGES-1];

  // Clamp the rail voltage to the grid
  assign issue_voltage = vavg[RAIL_IDX_W'(issue_core>>3)];

  always_ff @(posedge clk) begin
    if (issue_voltage < VBASE) begin
      a_vl <= '0;
    end else if (issue_voltage > VTOP) begin
      a_vl <= VL_W'(VTOP - VBASE);
    end else begin
      a_vl <= VL_W'(issue_voltage - VBASE);
    end
    a_temp    <= temp[issue_core];
    a_powered <= powered[issue_core];
  end

  // Find the cell and the fractions
  always_ff @(posedge clk) begin
    b_index <= GRID_IDX_W'(a_vl[VL_W-1:LEAK_VFRAC_W]) * GRID_IDX_W'(LEAK_POINTS)
        + GRID_IDX_W'(a_temp[TEMP_W-1:LEAK_TFRAC_W]);
    b_vf <= a_vl[LEAK_VFRAC_W-1:0];
    b_tf <= a_temp[LEAK_TFRAC_W-1:0];
    b_powered <= a_powered;
    b_gated <= FULL_WINDOW - a_powered;
  end

  // Read the four corners
  // The grid is padded with zeros to a power of two so that every index
  // value reads a defined entry. The cell index never passes the last one.
  assign grid_slots = (GRID_SLOTS * LEAK_W)'(grid);

  always_ff @(posedge clk) begin
    c_l00 <= grid_slots[b_index];
    c_l01 <= grid_slots[b_index+GRID_IDX_W'(1)];
    c_l10 <= grid_slots[b_index+GRID_IDX_W'(LEAK_POINTS)];
    c_l11 <= grid_slots[b_index+GRID_IDX_W'(LEAK_POINTS+1)];
    c_vf <= b_vf;
    c_tf <= b_tf;
    c_powered <= b_powered;
    c_retained <= POWERED_W'((RETAINED_W'(b_gated) * RETAINED_W'(ret_frac)) >> RET_FRAC_W);
  end

  // Differences along voltage, and the weight. Each product gets its own
  // copy of the voltage fraction to halve the fanout, kept because synthesis
  // joins equal registers.
  always_ff @(posedge clk) begin
    d_l00 <= $signed({1'b0, c_l00});
    d_l01 <= $signed({1'b0, c_l01});
    d_dv0 <= $signed({1'b0, c_l10}) - $signed({1'b0, c_l00});
    d_dv1 <= $signed({1'b0, c_l11}) - $signed({1'b0, c_l01});
    d_vf[0] <= c_vf;
    d_vf[1] <= c_vf;
    d_tf <= c_tf;
    d_weight <= c_powered + c_retained;
  end

  // Scale by the voltage fraction, with the corner value above the fraction
  // bits. Each interpolation is left as a sum and a carry row modulo
  // 2^VSUM_W, which holds every signed total, so this stage has no adder.
  logic [LEAK_VFRAC_W:0][VSUM_W-1:0] la_rows;
  logic [LEAK_VFRAC_W:0][VSUM_W-1:0] lb_rows;
  logic [VSUM_W-1:0] la_sum;
  logic [VSUM_W-1:0] la_carry;
  logic [VSUM_W-1:0] lb_sum;
  logic [VSUM_W-1:0] lb_carry;

  assign la_rows[LEAK_VFRAC_W] = VSUM_W'(d_l00) << LEAK_VFRAC_W;
  assign lb_rows[LEAK_VFRAC_W] = VSUM_W'(d_l01) << LEAK_VFRAC_W;

  for (genvar k = 0; k < LEAK_VFRAC_W; k++) begin : g_vrow
    assign la_rows[k] = (VSUM_W'(d_dv0) & {VSUM_W{d_vf[0][k]}}) << k;
    assign lb_rows[k] = (VSUM_W'(d_dv1) & {VSUM_W{d_vf[1][k]}}) << k;
  end

  msk_csa_tree #(
      .ROWS (LEAK_VFRAC_W + 1),
      .WIDTH(VSUM_W)
  ) u_la_csa (
      .rows (la_rows),
      .sum  (la_sum),
      .carry(la_carry)
  );

  msk_csa_tree #(
      .ROWS (LEAK_VFRAC_W + 1),
      .WIDTH(VSUM_W)
  ) u_lb_csa (
      .rows (lb_rows),
      .sum  (lb_sum),
      .carry(lb_carry)
  );

  always_ff @(posedge clk) begin
    e_la_sum <= la_sum;
    e_la_carry <= la_carry;
    e_lb_sum <= lb_sum;
    e_lb_carry <= lb_carry;
    e_tf <= d_tf;
    e_weight <= d_weight;
  end

  // Interpolate along voltage
  function automatic logic signed [DIFF_W-1:0] interpolate(logic [VSUM_W-1:0] sum_row,
                                                           logic [VSUM_W-1:0] carry_row);
    logic signed [VSUM_W-1:0] total;
    total = sum_row + carry_row;
    return DIFF_W'(total >>> LEAK_VFRAC_W);
  endfunction

  always_ff @(posedge clk) begin
    f_la <= interpolate(e_la_sum, e_la_carry);
    f_lb <= interpolate(e_lb_sum, e_lb_carry);
    f_tf <= e_tf;
    f_weight <= e_weight;
  end

  // Difference along temperature, scaled by the temperature fraction
  // The product (Lb - La) * tf is left as a sum and a carry row modulo
  // 2^TPROD_W, which holds every signed product, so that the difference and
  // the partial products share this stage and the next one holds only the
  // add. The difference is sign-extended, so the rows of the unsigned
  // multiply give the signed product's bits.
  logic signed [DIFF_W-1:0] f_dt;
  logic [TPROD_W-1:0] f_mt_sum;
  logic [TPROD_W-1:0] f_mt_carry;

  assign f_dt = f_lb - f_la;

  msk_csa_multiply #(
      .LEFT_W(TPROD_W),
      .RIGHT_W(LEAK_TFRAC_W),
      .PRODUCT_W(TPROD_W)
  ) u_temp_multiply (
      .left (TPROD_W'(f_dt)),
      .right(f_tf),
      .sum  (f_mt_sum),
      .carry(f_mt_carry)
  );

  always_ff @(posedge clk) begin
    g_la <= f_la;
    g_mt_sum <= f_mt_sum;
    g_mt_carry <= f_mt_carry;
    g_weight <= f_weight;
  end

  // Resolve the temperature product
  always_ff @(posedge clk) begin
    h_la <= g_la;
    h_mt <= g_mt_sum + g_mt_carry;
    h_weight <= g_weight;
  end

  // Interpolate along temperature and weight by the powered share
  // Lvt * w is taken as La * w + (Mt >>> 7) * w, with the rows of both
  // products reduced to a sum and a carry row modulo 2^WEIGHTED_W. Lvt lies
  // in 0 to 2^16 - 1, so the total is exact and no adder runs before the
  // multiply.
  logic signed [DIFF_W-1:0] temp_step;
  logic [2*POWERED_W-1:0][WEIGHTED_W-1:0] weight_rows;
  logic [WEIGHTED_W-1:0] weight_sum;
  logic [WEIGHTED_W-1:0] weight_carry;

  assign temp_step = DIFF_W'(h_mt >>> LEAK_TFRAC_W);

  for (genvar k = 0; k < POWERED_W; k++) begin : g_wrow
    assign weight_rows[k] = (WEIGHTED_W'(h_la) & {WEIGHTED_W{h_weight[k]}}) << k;
    assign weight_rows[POWERED_W+k] = (WEIGHTED_W'(temp_step) & {WEIGHTED_W{h_weight[k]}}) << k;
  end

  msk_csa_tree #(
      .ROWS (2 * POWERED_W),
      .WIDTH(WEIGHTED_W)
  ) u_weight_csa (
      .rows (weight_rows),
      .sum  (weight_sum),
      .carry(weight_carry)
  );

  always_ff @(posedge clk) begin
    i_sum   <= weight_sum;
    i_carry <= weight_carry;
  end

  // Resolve the weighted leakage
  always_ff @(posedge clk) begin
    j_weighted <= i_sum + i_carry;
  end

  assign leak = POWER_W'(j_weighted >> LEAK_SHIFT);

endmodule
