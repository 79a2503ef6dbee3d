// Rail sequencing engine

module msk_seq_rail
  import msk_pkg::*;
#(
    parameter int unsigned RAIL_CORES = 8
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic init_go,
    input vcode_t [NUM_LEVELS-1:0] op_vmin,

    // Targets, capped initial levels, caps of the present cycle and holds of the rail's cores
    input level_t [RAIL_CORES-1:0] committed,
    input level_t [RAIL_CORES-1:0] init_capped,
    input level_t [RAIL_CORES-1:0] cap_level,
    input level_t [RAIL_CORES-1:0] droop_cap,
    input level_t [RAIL_CORES-1:0] thermal_cap,
    input logic   [RAIL_CORES-1:0] droop_hold,

    // Ramp limiter
    output logic   [RAIL_CORES-1:0] ramp_req,
    output level_t [RAIL_CORES-1:0] ramp_from,
    output level_t [RAIL_CORES-1:0] ramp_to,
    input  logic   [RAIL_CORES-1:0] ramp_grant,

    // Clock channels
    output logic   [RAIL_CORES-1:0] clk_issue,
    output level_t [RAIL_CORES-1:0] clk_issue_level,
    input  logic   [RAIL_CORES-1:0] clk_ready,
    input  logic   [RAIL_CORES-1:0] clk_req,
    input  level_t [RAIL_CORES-1:0] last_req,
    input  level_t [RAIL_CORES-1:0] ceiling,
    input  logic   [RAIL_CORES-1:0] core_fault,

    // Regulator channel
    output logic   vreg_issue,
    output vcode_t vreg_issue_code,
    input  logic   vreg_ready,
    input  logic   vreg_idle,
    input  vcode_t setpoint,
    input  vcode_t vfloor,
    input  logic   rail_fault,

    output logic running
);

  localparam int unsigned TREE_STAGES = $clog2(RAIL_CORES);
  localparam int unsigned HOLD_CYCLES = TREE_STAGES + 2;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  typedef enum logic [1:0] {
    MODE_WAIT_EN,
    MODE_INIT_VOLT,
    MODE_INIT_CLOCK,
    MODE_RUN
  } mode_e;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_FREQ_DOWN,
    PH_VOLT_UP,
    PH_FREQ_UP,
    PH_VOLT_DOWN
  } phase_e;

  mode_e mode;
  phase_e phase;
  logic [HOLD_W-1:0] hold;
  logic vreg_sent;
  logic raised;
  logic [RAIL_CORES-1:0] init_sent;
  level_t [RAIL_CORES-1:0] plan;
  logic [RAIL_CORES-1:0] ramp_pend;

  // Levels whose table voltage the rail floor covers
  logic [NUM_LEVELS-1:0] level_safe;

  // Per-core terms
  level_t [RAIL_CORES-1:0] goal;
  logic [RAIL_CORES-1:0] floor_ok_goal;
  logic [RAIL_CORES-1:0] floor_ok_grant;
  logic [RAIL_CORES-1:0] cap_allows;
  level_t [RAIL_CORES-1:0] grant_level;
  level_t [RAIL_CORES-1:0] grant_capped;
  logic [RAIL_CORES-1:0] raise;
  logic [RAIL_CORES-1:0] lower;
  logic [RAIL_CORES-1:0] grant_issue;
  logic [RAIL_CORES-1:0] init_issue;
  logic [RAIL_CORES-1:0] init_lower;
  logic [RAIL_CORES-1:0] init_zero;
  level_t [RAIL_CORES-1:0] init_goal;
  level_t [RAIL_CORES-1:0] fast_cap;

  // Registered rail terms
  vcode_t [RAIL_CORES-1:0] need_up;
  vcode_t [RAIL_CORES-1:0] need_down;
  logic [RAIL_CORES-1:0] up_want;
  logic [RAIL_CORES-1:0] down_done;
  logic [RAIL_CORES-1:0] up_done;
  vcode_t volt_up;
  vcode_t volt_down;
  logic work;
  logic droop_any;
  logic up_any;
  logic hold_done;

  assign droop_any = |droop_hold;
  assign up_any = |up_want;
  assign hold_done = (hold == '0);
  assign running = (mode == MODE_RUN);

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    assign level_safe[level] = (op_vmin[level] <= vfloor);
  end

  // Per-core goals, floor checks and issue decisions
  // The goal, grant level and their maxima with the ceiling would be chains of compares. Each is
  // picked instead by compares of the registered levels made side by side, and the floor is
  // compared once per table level, so the issue decision is a few gates deep.
  for (genvar core = 0; core < RAIL_CORES; core++) begin : g_core
    logic   plan_low;
    logic   ramp_low;
    logic   goal_above;
    logic   grant_above;
    level_t goal_top;
    level_t grant_top;
    logic   goal_rises;
    logic   grant_rises;
    logic   droop_low;
    logic   droop_below;
    logic   thermal_below;
    logic   grant_under;
    logic   init_under;

    // Pick the goal and the grant level
    assign plan_low = (plan[core] < committed[core]);
    assign goal[core] = plan_low ? plan[core] : committed[core];
    assign ramp_low = plan_low ? (ramp_to[core] < plan[core]) : (ramp_to[core] < committed[core]);
    assign grant_level[core] = ramp_low ? ramp_to[core] : goal[core];

    // Compare both with the ceiling and the last request
    assign goal_above = plan_low ? (plan[core] > ceiling[core]) : (committed[core] > ceiling[core]);
    assign grant_above = ramp_low ? (ramp_to[core] > ceiling[core]) : goal_above;
    assign goal_rises = plan_low ? (plan[core] > last_req[core])
        : (committed[core] > last_req[core]);
    assign grant_rises = ramp_low ? (ramp_to[core] > last_req[core]) : goal_rises;

    // Check the floor at the higher of each level and the ceiling
    assign goal_top = goal_above ? goal[core] : ceiling[core];
    assign grant_top = grant_above ? grant_level[core] : ceiling[core];
    assign floor_ok_goal[core] = level_safe[goal_top];
    assign floor_ok_grant[core] = level_safe[grant_top];

    // The caps of this cycle, which committed shows three cycles later
    // Each cap is compared on its own, so that the lower of the two is not in the path.
    assign droop_low = (droop_cap[core] < thermal_cap[core]);
    assign fast_cap[core] = droop_low ? droop_cap[core] : thermal_cap[core];
    assign cap_allows[core] = (droop_cap[core] > last_req[core])
        && (thermal_cap[core] > last_req[core]);
    assign droop_below = (droop_cap[core] < last_req[core]);
    assign thermal_below = (thermal_cap[core] < last_req[core]);
    assign grant_under = (grant_level[core] < droop_cap[core])
        && (grant_level[core] < thermal_cap[core]);
    assign grant_capped[core] = grant_under ? grant_level[core] : fast_cap[core];

    assign raise[core] = running && (phase == PH_FREQ_UP) && hold_done && !ramp_pend[core]
        && clk_ready[core] && !core_fault[core] && !rail_fault
        && goal_rises && cap_allows[core] && floor_ok_goal[core];

    // The floor is checked on the uncapped level, which covers the capped one
    assign grant_issue[core] = running && (phase == PH_FREQ_UP) && ramp_pend[core] && ramp_grant[core] && clk_ready[core]
        && !core_fault[core] && !rail_fault && grant_rises
        && cap_allows[core] && floor_ok_grant[core];

    assign lower[core] = running && clk_ready[core] && (committed[core] < last_req[core]);

    // Initial level under the caps of this cycle, lowered again if a cap falls
    assign init_under = (init_capped[core] < droop_cap[core])
        && (init_capped[core] < thermal_cap[core]);
    assign init_goal[core] = init_under ? init_capped[core] : fast_cap[core];
    assign init_issue[core] = (mode == MODE_INIT_CLOCK) && !init_sent[core] && clk_ready[core];

    // The level is unknown during the voltage step, so a core that may run above its caps goes
    // to level 0, which is safe at any voltage. The first sequence raises it through the ramp
    // limiter, so the clock step does not raise such cores together.
    assign init_zero[core] = (mode == MODE_INIT_VOLT) && clk_ready[core]
        && ((cap_level[core] < last_req[core]) || droop_below || thermal_below);
    assign init_lower[core] = (mode == MODE_INIT_CLOCK) && init_sent[core] && clk_ready[core]
        && ((init_capped[core] < last_req[core]) || droop_below || thermal_below);

    assign clk_issue[core] = lower[core] | grant_issue[core] | init_issue[core] | init_lower[core]
        | init_zero[core];
    assign clk_issue_level[core] = init_zero[core] ? level_t'(0) :
        (init_issue[core] || init_lower[core]) ? init_goal[core] :
        lower[core] ? committed[core] : grant_capped[core];

    assign ramp_req[core] = ramp_pend[core];

    // Ramp requests are held until granted
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ramp_pend[core] <= 1'b0;
        ramp_from[core] <= '0;
        ramp_to[core]   <= '0;
      end else if (ramp_pend[core]) begin
        if (ramp_grant[core]) ramp_pend[core] <= 1'b0;
      end else if (raise[core]) begin
        ramp_pend[core] <= 1'b1;
        ramp_from[core] <= last_req[core];
        ramp_to[core]   <= goal[core];
      end
    end

    // Register the voltage needs and phase flags
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        need_up[core]   <= '0;
        need_down[core] <= '0;
        up_want[core]   <= 1'b0;
        down_done[core] <= 1'b0;
        up_done[core]   <= 1'b0;
      end else begin
        need_up[core] <= core_fault[core] ? '0 : op_vmin[goal[core]];
        if (core_fault[core] || (committed[core] <= ceiling[core])) begin
          need_down[core] <= op_vmin[ceiling[core]];
        end else begin
          need_down[core] <= op_vmin[committed[core]];
        end
        up_want[core] <= !core_fault[core] && (committed[core] > last_req[core]);
        down_done[core] <= !clk_req[core] && ((last_req[core] <= plan[core])
            || (last_req[core] <= committed[core]) || core_fault[core]);
        up_done[core] <= !ramp_pend[core] && !clk_req[core]
            && (!goal_rises || core_fault[core] || rail_fault
            || !floor_ok_goal[core]);
      end
    end
  end

  // Rail voltage targets
  msk_seq_max_tree #(
      .NUM_INPUTS(RAIL_CORES),
      .WIDTH(VCODE_W)
  ) u_up_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in(need_up),
      .out(volt_up)
  );

  msk_seq_max_tree #(
      .NUM_INPUTS(RAIL_CORES),
      .WIDTH(VCODE_W)
  ) u_down_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in(need_down),
      .out(volt_down)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) work <= 1'b0;
    else work <= (|up_want) || (volt_down < setpoint);
  end

  // Regulator requests
  always_comb begin
    vreg_issue = 1'b0;
    vreg_issue_code = op_vmin[TOP_LEVEL];
    if ((mode == MODE_INIT_VOLT) && !vreg_sent && vreg_ready && !rail_fault) begin
      vreg_issue = 1'b1;
    end else if (running && hold_done && !vreg_sent && vreg_ready && !rail_fault) begin
      if ((phase == PH_VOLT_UP) && (volt_up > setpoint)) begin
        vreg_issue = 1'b1;
        vreg_issue_code = volt_up;
      end else if ((phase == PH_VOLT_DOWN) && !raised && (volt_down < setpoint) && !droop_any) begin
        vreg_issue = 1'b1;
        vreg_issue_code = volt_down;
      end
    end
  end

  // Initialization and sequence phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode <= MODE_WAIT_EN;
      phase <= PH_IDLE;
      hold <= '0;
      vreg_sent <= 1'b0;
      raised <= 1'b0;
      init_sent <= '0;
      plan <= '0;
    end else begin
      if (!hold_done) hold <= hold - 1'b1;
      if (vreg_issue) vreg_sent <= 1'b1;
      init_sent <= init_sent | init_issue | init_zero;

      case (mode)
        MODE_WAIT_EN: begin
          if (init_go) mode <= MODE_INIT_VOLT;
        end

        MODE_INIT_VOLT: begin
          if (vreg_sent && vreg_idle && !rail_fault && (vfloor >= op_vmin[TOP_LEVEL])) begin
            mode <= MODE_INIT_CLOCK;
          end
        end

        MODE_INIT_CLOCK: begin
          if (((init_sent | core_fault) == '1) && (clk_req == '0) && (clk_issue == '0)) begin
            mode  <= MODE_RUN;
            phase <= PH_IDLE;
            hold  <= HOLD_W'(HOLD_CYCLES);
          end
        end

        MODE_RUN: begin
          case (phase)
            PH_IDLE: begin
              if (hold_done && work && !rail_fault && vreg_idle) begin
                phase <= PH_FREQ_DOWN;
                hold <= HOLD_W'(HOLD_CYCLES);
                plan <= committed;
                vreg_sent <= 1'b0;
                raised <= 1'b0;
              end
            end

            // The done flags are a cycle old, so also check the requests of this cycle
            PH_FREQ_DOWN: begin
              if (rail_fault) begin
                phase <= PH_IDLE;
              end else if (hold_done && (down_done == '1) && (lower == '0) && (clk_req == '0)) begin
                phase <= PH_VOLT_UP;
                hold  <= HOLD_W'(HOLD_CYCLES);
              end
            end

            PH_VOLT_UP: begin
              if (rail_fault) begin
                phase <= PH_IDLE;
              end else if (vreg_issue) begin
                raised <= 1'b1;
              end else if (hold_done && (vreg_sent ? vreg_idle : (volt_up <= setpoint))) begin
                phase <= PH_FREQ_UP;
                hold  <= HOLD_W'(HOLD_CYCLES);
              end
            end

            // The done flags are a cycle old, so also check that nothing starts this cycle
            PH_FREQ_UP: begin
              if (rail_fault) begin
                phase <= PH_IDLE;
              end else if (hold_done && (up_done == '1) && (raise == '0) && (ramp_pend == '0)) begin
                phase <= PH_VOLT_DOWN;
                hold <= HOLD_W'(HOLD_CYCLES);
                vreg_sent <= 1'b0;
              end
            end

            // A decrease held by a droop is given up for a waiting increase, and the next
            // sequence computes it again
            PH_VOLT_DOWN: begin
              if (rail_fault) begin
                phase <= PH_IDLE;
              end else if (vreg_sent) begin
                if (vreg_idle && !vreg_issue) phase <= PH_IDLE;
              end else if (hold_done && !vreg_issue && (raised || (volt_down >= setpoint))) begin
                phase <= PH_IDLE;
              end else if (hold_done && droop_any && up_any) begin
                phase <= PH_IDLE;
              end
            end

            default: phase <= PH_IDLE;
          endcase
        end

        default: mode <= MODE_WAIT_EN;
      endcase
    end
  end

endmodule
