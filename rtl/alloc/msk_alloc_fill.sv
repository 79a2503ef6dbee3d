// Fill pass in rotating order

module msk_alloc_fill
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned SLACK_W = BUDGET_W + 1
) (
    input logic clk,
    input logic [NUM_CORES-1:0] in_eligible,
    input power_t in_delta[NUM_CORES],
    input logic signed [SLACK_W-1:0] in_rail_slack[NUM_RAILS],
    input logic signed [SLACK_W-1:0] in_pkg_slack,
    input logic [CORE_W-1:0] in_rot,
    output logic [NUM_CORES-1:0] accept
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned LOCAL_W = $clog2(PER_RAIL);
  localparam int unsigned SUM_W = BUDGET_W;
  localparam int unsigned LATENCY = 4 + LOCAL_W + CORE_W;

  // Inputs carried down the pipeline
  logic [CORE_W-1:0] rot_q[LATENCY];
  power_t delta_q[LATENCY][NUM_CORES];
  logic signed [SLACK_W-1:0] rail_slack_q[LATENCY][NUM_RAILS];
  logic signed [SLACK_W-1:0] pkg_slack_q[LATENCY];

  always_ff @(posedge clk) begin
    rot_q[0] <= in_rot;
    delta_q[0] <= in_delta;
    rail_slack_q[0] <= in_rail_slack;
    pkg_slack_q[0] <= in_pkg_slack;
    for (int s = 1; s < LATENCY; s++) begin
      rot_q[s] <= rot_q[s-1];
      delta_q[s] <= delta_q[s-1];
      rail_slack_q[s] <= rail_slack_q[s-1];
      pkg_slack_q[s] <= pkg_slack_q[s-1];
    end
  end

  // Rotate each rail's cores
  logic [SUM_W-1:0] rail_sum[LOCAL_W+1][NUM_RAILS][PER_RAIL];
  logic rail_el[LOCAL_W+1][NUM_RAILS][PER_RAIL];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int i = 0; i < PER_RAIL; i++) begin
        automatic logic [LOCAL_W-1:0] j = LOCAL_W'(in_rot) + LOCAL_W'(i);
        rail_el[0][r][i] <= in_eligible[r*PER_RAIL+int'(j)];
        rail_sum[0][r][i] <= in_eligible[r*PER_RAIL+int'(j)] ?
            SUM_W'(in_delta[r*PER_RAIL+int'(j)]) : '0;
      end
    end
  end

  // Prefix sums within each rail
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
  logic [NUM_CORES-1:0] rail_accept;

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int i = 0; i < PER_RAIL; i++) begin
        automatic logic [LOCAL_W-1:0] j = LOCAL_W'(rot_q[LOCAL_W]) + LOCAL_W'(i);
        rail_accept[r*PER_RAIL+int'(j)] <= rail_el[LOCAL_W][r][i] && ($signed(
            {1'b0, rail_sum[LOCAL_W][r][i]}
        ) <= rail_slack_q[LOCAL_W][r]);
      end
    end
  end

  // Rotate the package order
  logic [SUM_W-1:0] pkg_sum[CORE_W+1][NUM_CORES];
  logic pkg_el[CORE_W+1][NUM_CORES];
  localparam int unsigned PKG_IN = LOCAL_W + 1;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_CORES; i++) begin
      automatic logic [CORE_W-1:0] c = rot_q[PKG_IN] + CORE_W'(i);
      pkg_el[0][i]  <= rail_accept[c];
      pkg_sum[0][i] <= rail_accept[c] ? SUM_W'(delta_q[PKG_IN][c]) : '0;
    end
  end

  // Prefix sums over the package
  for (genvar lv = 0; lv < CORE_W; lv++) begin : g_pkg_prefix
    always_ff @(posedge clk) begin
      for (int i = 0; i < NUM_CORES; i++) begin
        pkg_el[lv+1][i] <= pkg_el[lv][i];
        if (i >= (1 << lv)) begin
          pkg_sum[lv+1][i] <= pkg_sum[lv][i] + pkg_sum[lv][i-(1<<lv)];
        end else begin
          pkg_sum[lv+1][i] <= pkg_sum[lv][i];
        end
      end
    end
  end

  // Take the run that fits the package
  localparam int unsigned PKG_OUT = PKG_IN + 1 + CORE_W;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_CORES; i++) begin
      automatic logic [CORE_W-1:0] c = rot_q[PKG_OUT] + CORE_W'(i);
      accept[c] <= pkg_el[CORE_W][i] && ($signed(
          {1'b0, pkg_sum[CORE_W][i]}
      ) <= pkg_slack_q[PKG_OUT]);
    end
  end

endmodule
