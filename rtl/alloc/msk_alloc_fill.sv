// Fill round selection in rotating order

module msk_alloc_fill
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned SLACK_W = BUDGET_W + 1,
    localparam int unsigned DELTA_W = POWER_W + LOCAL_W + 1
) (
    input logic clk,
    input logic [NUM_CORES-1:0] in_eligible,
    input logic [DELTA_W-1:0] in_delta[NUM_CORES],
    input logic signed [SLACK_W-1:0] in_rail_slack[NUM_RAILS],
    input logic signed [SLACK_W-1:0] in_pkg_slack,
    input logic [CORE_W-1:0] in_rot,
    output logic [NUM_CORES-1:0] rail_accept,
    output logic [NUM_RAILS-1:0] rail_refused,
    output logic [NUM_CORES-1:0] accept
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned RAIL_W = DELTA_W + LOCAL_W;
  localparam int unsigned SUM_W = DELTA_W + CORE_W;
  localparam int unsigned RAIL_IDX_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int unsigned PKG_IN = LOCAL_W + 1;
  localparam int unsigned PKG_OUT = PKG_IN + 1 + CORE_W;

  // Carry each input only as far as its last use
  logic [CORE_W-1:0] rot_q[PKG_OUT+1];
  logic [DELTA_W-1:0] delta_q[PKG_IN+1][NUM_CORES];
  logic signed [SLACK_W-1:0] rail_slack_q[LOCAL_W+1][NUM_RAILS];
  logic signed [SLACK_W-1:0] pkg_slack_q[PKG_OUT+1];

  always_ff @(posedge clk) begin
    rot_q[0] <= in_rot;
    delta_q[0] <= in_delta;
    rail_slack_q[0] <= in_rail_slack;
    pkg_slack_q[0] <= in_pkg_slack;
    for (int s = 1; s <= PKG_OUT; s++) begin
      rot_q[s] <= rot_q[s-1];
      pkg_slack_q[s] <= pkg_slack_q[s-1];
    end
    for (int s = 1; s <= PKG_IN; s++) delta_q[s] <= delta_q[s-1];
    for (int s = 1; s <= LOCAL_W; s++) rail_slack_q[s] <= rail_slack_q[s-1];
  end

  // Rail order starts at core rot on its rail and at the first core on every other rail
  function automatic logic [LOCAL_W-1:0] rail_first(logic [CORE_W-1:0] rot,
                                                    logic [RAIL_IDX_W-1:0] rail);
    return (RAIL_IDX_W'(rot >> LOCAL_W) == rail) ? LOCAL_W'(rot) : '0;
  endfunction

  // Core (by + i) of the result is element i
  function automatic logic [NUM_CORES-1:0] unrotate(logic [NUM_CORES-1:0] value,
                                                    logic [CORE_W-1:0] by);
    logic [NUM_CORES-1:0] moved;
    for (int b = 0; b < CORE_W; b++) begin
      for (int i = 0; i < NUM_CORES; i++) moved[i] = value[(i+NUM_CORES-(1<<b))%NUM_CORES];
      if (by[b]) value = moved;
    end
    return value;
  endfunction

  // Put each rail's cores in rail order
  logic [RAIL_W-1:0] rail_sum[LOCAL_W+1][NUM_RAILS][PER_RAIL];
  logic rail_el[LOCAL_W+1][NUM_RAILS][PER_RAIL];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int i = 0; i < PER_RAIL; i++) begin
        automatic logic [LOCAL_W-1:0] j = rail_first(in_rot, RAIL_IDX_W'(r)) + LOCAL_W'(i);
        automatic logic [ CORE_W-1:0] c = CORE_W'(r * PER_RAIL + int'(j));
        rail_el[0][r][i]  <= in_eligible[c];
        rail_sum[0][r][i] <= in_eligible[c] ? RAIL_W'(in_delta[c]) : '0;
      end
    end
  end

  // Add up the charges within each rail
  for (genvar lv = 0; lv < LOCAL_W; lv++) begin : g_rail_prefix
    always_ff @(posedge clk) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        for (int i = 0; i < PER_RAIL; i++) begin
          rail_el[lv+1][r][i] <= rail_el[lv][r][i];
          if (i >= (1 << lv)) begin
            rail_sum[lv+1][r][i] <= rail_sum[lv][r][i] + rail_sum[lv][r][i-(1<<lv)];
          end else begin
            rail_sum[lv+1][r][i] <= rail_sum[lv][r][i];
          end
        end
      end
    end
  end

  // Take the run that fits each rail
  logic [RAIL_W:0] rail_run[NUM_RAILS][PER_RAIL];
  logic signed [RAIL_W:0] rail_limit[NUM_RAILS];

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_limit[r] = (RAIL_W + 1)'(rail_slack_q[LOCAL_W][r]);
      for (int i = 0; i < PER_RAIL; i++) rail_run[r][i] = {1'b0, rail_sum[LOCAL_W][r][i]};
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic refused = 1'b0;
      for (int i = 0; i < PER_RAIL; i++) begin
        automatic logic [LOCAL_W-1:0] j = rail_first(rot_q[LOCAL_W], RAIL_IDX_W'(r)) + LOCAL_W'(i);
        automatic logic fits;
        fits = $signed(rail_run[r][i]) <= rail_limit[r];
        rail_accept[r*PER_RAIL+int'(j)] <= rail_el[LOCAL_W][r][i] && fits;
        refused = refused || (rail_el[LOCAL_W][r][i] && !fits);
      end
      rail_refused[r] <= refused;
    end
  end

  // Rotate the package order
  logic [SUM_W-1:0] pkg_sum[CORE_W][NUM_CORES];
  logic pkg_el[CORE_W+1][NUM_CORES];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_CORES; i++) begin
      automatic logic [CORE_W-1:0] c = rot_q[PKG_IN] + CORE_W'(i);
      pkg_el[0][i]  <= rail_accept[c];
      pkg_sum[0][i] <= rail_accept[c] ? SUM_W'(delta_q[PKG_IN][c]) : '0;
    end
  end

  // Prefix sums over the package
  // Each add is split into halves with the upper half picked by the lower
  // carry, because the synthesized adders ripple.
  localparam int unsigned LOW_W = SUM_W / 2;

  function automatic logic [SUM_W-1:0] split_add(logic [SUM_W-1:0] left, logic [SUM_W-1:0] right);
    logic [LOW_W:0] low;
    logic [SUM_W-LOW_W-1:0] high_plain;
    logic [SUM_W-LOW_W-1:0] high_raised;
    low = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
    high_plain = left[SUM_W-1:LOW_W] + right[SUM_W-1:LOW_W];
    high_raised = left[SUM_W-1:LOW_W] + right[SUM_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_raised : high_plain, low[LOW_W-1:0]};
  endfunction

  for (genvar lv = 0; lv < CORE_W - 1; lv++) begin : g_pkg_prefix
    always_ff @(posedge clk) begin
      for (int i = 0; i < NUM_CORES; i++) begin
        pkg_el[lv+1][i] <= pkg_el[lv][i];
        if (i >= (1 << lv)) begin
          pkg_sum[lv+1][i] <= split_add(pkg_sum[lv][i], pkg_sum[lv][i-(1<<lv)]);
        end else begin
          pkg_sum[lv+1][i] <= pkg_sum[lv][i];
        end
      end
    end
  end

  // Test the package limit inside the last prefix level. The limit comes off
  // the last partial sum in the same carry-save tree, so only the sign needs
  // a carry chain and the rotation below gets a cycle to itself.
  localparam int unsigned LAST = CORE_W - 1;
  localparam int unsigned ROOM_W = SUM_W + 3;

  logic signed [ROOM_W-1:0] pkg_limit;
  logic [NUM_CORES-1:0] pkg_fits;

  assign pkg_limit = ROOM_W'(pkg_slack_q[PKG_OUT-1]);

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_CORES; i++) begin
      automatic logic signed [ROOM_W-1:0] room = pkg_limit - $signed(ROOM_W'(pkg_sum[LAST][i]));
      if (i >= (1 << LAST)) room = room - $signed(ROOM_W'(pkg_sum[LAST][i-(1<<LAST)]));
      pkg_el[CORE_W][i] <= pkg_el[LAST][i];
      pkg_fits[i] <= !room[ROOM_W-1];
    end
  end

  // Take the run that fits the package. The rotation back to core order is
  // a barrel of 2:1 muxes, because a write at a computed index builds a chain
  // of one compare per core in front of every bit.
  logic [NUM_CORES-1:0] pkg_take;

  always_comb begin
    for (int i = 0; i < NUM_CORES; i++) pkg_take[i] = pkg_el[CORE_W][i] && pkg_fits[i];
  end

  always_ff @(posedge clk) begin
    accept <= unrotate(pkg_take, rot_q[PKG_OUT]);
  end

endmodule
