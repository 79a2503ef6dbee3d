// Sequencer formal harness

module msk_seq_formal
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned NUM_RAILS = 2,
    parameter int unsigned VMIN_TOP = 2,
    parameter int unsigned SLEW_MIN = 'hC00,
    parameter int unsigned SETTLE_MAX = 1,
    parameter int unsigned TIMEOUT_MAX = 3
) (
    input logic clk,

    // Free inputs of the block
    input logic rst_n,
    input logic loop_en,
    input logic target_valid,
    input level_t [NUM_CORES-1:0] target_level,
    input level_t [NUM_CORES-1:0] sw_floor,
    input level_t [NUM_CORES-1:0] sw_ceiling,
    input level_t [NUM_CORES-1:0] thermal_level,
    input level_t [NUM_CORES-1:0] droop_level,
    input level_t [NUM_CORES-1:0] idle_level,
    input logic [NUM_CORES-1:0] droop_hold,
    input logic [NUM_CORES-1:0] ramp_grant,
    input logic [NUM_CORES-1:0] clk_fault_clr,
    input logic [NUM_RAILS-1:0] vreg_fault_clr,

    // Free device behaviour
    input logic [NUM_RAILS-1:0] vreg_ack,
    input logic [NUM_RAILS-1:0] vreg_take,
    input logic [NUM_RAILS-1:0][VRAIL_W+SLEW_FRAC-1:0] slew_amount,
    input logic [NUM_CORES-1:0] clkgen_ack,
    input logic [NUM_CORES-1:0] clk_take,
    input logic [NUM_RAILS-1:0] vreg_finish,
    input logic [NUM_CORES-1:0] clk_finish,

    // Configuration, held constant below
    input vcode_t [NUM_LEVELS-1:0] op_vmin,
    input level_t init_level,
    input slew_t slew_step,
    input timer_t settle,
    input timer_t vreg_timeout,
    input timer_t clk_timeout
);

  localparam int unsigned RAIL_CORES = NUM_CORES / NUM_RAILS;
  localparam int unsigned VOLT_W = VRAIL_W + SLEW_FRAC;
  localparam int unsigned VOLT_PER_CODE = VRAIL_PER_VCODE << SLEW_FRAC;

  typedef logic [VOLT_W-1:0] volt_t;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(8)
  ) cfg ();
  msk_target_if #(.NUM_CORES(NUM_CORES)) target ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) thermal_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) droop_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) idle_cap ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) ramp ();
  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate ();
  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();

  vcode_t [NUM_RAILS-1:0] vreg_code;
  logic [NUM_RAILS-1:0] vreg_req;
  clk_code_t [NUM_CORES-1:0] clkgen_code;
  logic [NUM_CORES-1:0] clkgen_req;

  // Clock codes equal levels, so the environment reads the level from the code
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_table
    assign cfg.op_clk_code[level] = clk_code_t'(level);
  end

  assign cfg.loop_en = loop_en;
  assign cfg.init_level = init_level;
  assign cfg.op_vmin = op_vmin;
  assign cfg.slew_step = slew_step;
  assign cfg.settle = settle;
  assign cfg.vreg_timeout = vreg_timeout;
  assign cfg.clk_timeout = clk_timeout;
  assign cfg.sw_floor = sw_floor;
  assign cfg.sw_ceiling = sw_ceiling;
  assign cfg.vreg_fault_clr = vreg_fault_clr;
  assign cfg.clk_fault_clr = clk_fault_clr;
  assign target.valid = target_valid;
  assign target.level = target_level;
  assign target.budget = '0;
  assign target.reason = '0;
  assign thermal_cap.cap = thermal_level;
  assign droop_cap.cap = droop_level;
  assign idle_cap.cap = idle_level;
  assign ramp.grant = ramp_grant;

  msk_opp_sequencer #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .target(target),
      .thermal_cap(thermal_cap),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .droop_hold(droop_hold),
      .ramp(ramp),
      .opstate(opstate),
      .status(status),
      .vreg_code(vreg_code),
      .vreg_req(vreg_req),
      .vreg_ack(vreg_ack),
      .clkgen_code(clkgen_code),
      .clkgen_req(clkgen_req),
      .clkgen_ack(clkgen_ack)
  );

  logic first = 1'b1;
  vcode_t [NUM_LEVELS-1:0] op_vmin_q;
  level_t init_level_q;
  slew_t slew_step_q;
  timer_t settle_q;
  timer_t vreg_timeout_q;
  timer_t clk_timeout_q;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    op_vmin_q <= op_vmin;
    init_level_q <= init_level;
    slew_step_q <= slew_step;
    settle_q <= settle;
    vreg_timeout_q <= vreg_timeout;
    clk_timeout_q <= clk_timeout;
  end

  // Hold the configuration constant
  always_comb begin
    if (!first) begin
      assume (op_vmin == op_vmin_q);
      assume (init_level == init_level_q);
      assume (slew_step == slew_step_q);
      assume (settle == settle_q);
      assume (vreg_timeout == vreg_timeout_q);
      assume (clk_timeout == clk_timeout_q);
    end
  end

  // Bound the configuration so that a full-range slew fits the depth
  always_comb begin
    if (first) assume ((vreg_req == '0) && (clkgen_req == '0));
    assume (op_vmin[TOP_LEVEL] <= vcode_t'(VMIN_TOP));
    assume (slew_step >= slew_t'(SLEW_MIN));
    assume (settle <= timer_t'(SETTLE_MAX));
    assume (vreg_timeout <= timer_t'(TIMEOUT_MAX));
    assume (clk_timeout <= timer_t'(TIMEOUT_MAX));
    if (first) assume (!rst_n);
  end

  timer_t vreg_limit;
  timer_t clk_limit;

  assign vreg_limit = (vreg_timeout == '0) ? timer_t'(1) : vreg_timeout;
  assign clk_limit  = (clk_timeout == '0) ? timer_t'(1) : clk_timeout;

  for (genvar level = 1; level < NUM_LEVELS; level++) begin : g_monotonic
    always_comb assume (op_vmin[level-1] <= op_vmin[level]);
  end

  // Regulators: take a code only while requested, slew no slower than programmed. A request
  // that a reset cuts short may still be finished, with its acknowledge, within one timeout
  // counted from the reset cycle.
  volt_t  [NUM_RAILS-1:0] volt;
  vcode_t [NUM_RAILS-1:0] vreg_taken;
  logic   [NUM_RAILS-1:0] vcut_pending = '0;
  vcode_t [NUM_RAILS-1:0] vcut_code;
  timer_t [NUM_RAILS-1:0] vcut_age;

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_vreg
    volt_t goal;
    volt_t distance;
    volt_t step;
    volt_t least;

    assign goal = volt_t'(vreg_taken[rail]) * volt_t'(VOLT_PER_CODE);
    assign distance = (goal > volt[rail]) ? (goal - volt[rail]) : (volt[rail] - goal);
    assign step = (slew_step == '0) ? volt_t'(1) : volt_t'(slew_step);
    assign least = (step < distance) ? step : distance;

    always_comb begin
      assume (slew_amount[rail] >= least);
      assume (slew_amount[rail] <= distance);
      assume (!vreg_finish[rail] || (vcut_pending[rail] && vreg_ack[rail]));
      if (vcut_pending[rail] && (vcut_age[rail] >= vreg_limit)) assume (vreg_finish[rail]);
    end

    always_ff @(posedge clk) begin
      if (goal > volt[rail]) volt[rail] <= volt[rail] + slew_amount[rail];
      else volt[rail] <= volt[rail] - slew_amount[rail];
      if (vreg_finish[rail]) vreg_taken[rail] <= vcut_code[rail];
      else if (vreg_req[rail] && (vreg_take[rail] || vreg_ack[rail]))
        vreg_taken[rail] <= vreg_code[rail];
    end

    always_ff @(posedge clk) begin
      if (!rst_n && vreg_req[rail] && !vreg_ack[rail]) begin
        vcut_pending[rail] <= 1'b1;
        vcut_code[rail] <= vreg_code[rail];
        vcut_age[rail] <= timer_t'(2);
      end else if (vreg_finish[rail]) begin
        vcut_pending[rail] <= 1'b0;
      end else if (vcut_pending[rail]) begin
        vcut_age[rail] <= vcut_age[rail] + timer_t'(1);
      end
    end
  end

  // Clock generators: relock only to a requested code, or to one cut short by a reset
  level_t [NUM_CORES-1:0] core_level;
  logic   [NUM_CORES-1:0] ccut_pending = '0;
  level_t [NUM_CORES-1:0] ccut_level;
  timer_t [NUM_CORES-1:0] ccut_age;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_clkgen
    localparam int unsigned RAIL = core / RAIL_CORES;

    always_comb begin
      assume (!clk_finish[core] || (ccut_pending[core] && clkgen_ack[core]));
      if (ccut_pending[core] && (ccut_age[core] >= clk_limit)) assume (clk_finish[core]);
    end

    always_ff @(posedge clk) begin
      if (clk_finish[core]) begin
        core_level[core] <= ccut_level[core];
      end else if (clkgen_req[core] && (clk_take[core] || clkgen_ack[core])) begin
        core_level[core] <= level_t'(clkgen_code[core]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n && clkgen_req[core] && !clkgen_ack[core]) begin
        ccut_pending[core] <= 1'b1;
        ccut_level[core] <= level_t'(clkgen_code[core]);
        ccut_age[core] <= timer_t'(2);
      end else if (clk_finish[core]) begin
        ccut_pending[core] <= 1'b0;
      end else if (ccut_pending[core]) begin
        ccut_age[core] <= ccut_age[core] + timer_t'(1);
      end
    end

    // Start safe but unknown to the block
    always_comb begin
      if (first) begin
        assume (volt[RAIL] >= volt_t'(op_vmin[core_level[core]]) * volt_t'(VOLT_PER_CODE));
        assume (vreg_taken[RAIL] >= op_vmin[core_level[core]]);
      end
    end

`ifdef SEQ_SAFETY
    // No rail is ever below the table voltage of a core's real level
    always_comb begin
      assert (volt[RAIL] >= volt_t'(op_vmin[core_level[core]]) * volt_t'(VOLT_PER_CODE));
    end
`endif
  end

`ifdef SEQ_HANDSHAKE
  logic   rst_n_q = 1'b0;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // Every request ends within its timeout, and a timeout leaves safe bounds
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_vreg_check
    timer_t age = '0;
    logic   req_q = 1'b0;
    logic   ack_q = 1'b0;
    vcode_t code_q = '0;

    always_ff @(posedge clk) begin
      age <= (rst_n && vreg_req[rail]) ? age + timer_t'(1) : '0;
      req_q <= vreg_req[rail];
      ack_q <= vreg_ack[rail];
      code_q <= vreg_code[rail];
    end

    always_comb begin
      assert (!vreg_req[rail] || (age < vreg_limit));
      if (rst_n && rst_n_q && req_q && !vreg_req[rail] && !ack_q) begin
        assert (status.vreg_timeout[rail] && (opstate.vfloor[rail] <= code_q));
      end
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_clk_check
    timer_t age = '0;
    logic   req_q = 1'b0;
    logic   ack_q = 1'b0;
    level_t level_q = '0;

    always_ff @(posedge clk) begin
      age <= (rst_n && clkgen_req[core]) ? age + timer_t'(1) : '0;
      req_q <= clkgen_req[core];
      ack_q <= clkgen_ack[core];
      level_q <= level_t'(clkgen_code[core]);
    end

    always_comb begin
      assert (!clkgen_req[core] || (age < clk_limit));
      if (rst_n && rst_n_q && req_q && !clkgen_req[core] && !ack_q) begin
        assert (status.clk_timeout[core] && (opstate.ceiling[core] >= level_q));
      end
    end
  end
`endif

`ifdef SEQ_COVER
  localparam int unsigned PH_VOLT_DOWN = 4;

  logic capped_grant;
  logic held_decrease_left;

  // An increase cut by a cap of its own cycle, and a held decrease left for an increase
  assign capped_grant = u_dut.g_rail[0].u_rail.grant_issue[0] &&
      (u_dut.g_rail[0].u_rail.grant_capped[0] < u_dut.g_rail[0].u_rail.grant_level[0]);
  assign held_decrease_left = (u_dut.g_rail[0].u_rail.phase == PH_VOLT_DOWN) &&
      !u_dut.g_rail[0].u_rail.vreg_sent && !u_dut.g_rail[0].u_rail.raised &&
      u_dut.g_rail[0].u_rail.hold_done && u_dut.g_rail[0].u_rail.droop_any &&
      u_dut.g_rail[0].u_rail.up_any && !u_dut.g_rail[0].u_rail.rail_fault &&
      (u_dut.g_rail[0].u_rail.volt_down < u_dut.g_rail[0].u_rail.setpoint);

  // Reach initialization, a raise and a lowering of a rail, and both cases above
  always_comb begin
    cover (!first && opstate.init_done);
    cover (!first && opstate.init_done && vreg_req[0] && (vreg_code[0] < op_vmin[TOP_LEVEL]));
    cover (!first && opstate.init_done && (ramp.req != '0));
    cover (!first && capped_grant);
    cover (!first && held_decrease_left);
  end
`endif

`ifdef SEQ_HELPERS
  // State codes of the channel and rail enums, in their declared order
  localparam int unsigned HS_IDLE = 0;
  localparam int unsigned HS_REQ = 1;
  localparam int unsigned HS_GUARD = 3;
  localparam int unsigned HS_GUARD_HELD = 4;
  localparam int unsigned WAIT_IDLE = 0;
  localparam int unsigned WAIT_LOAD = 2;
  localparam int unsigned WAIT_SLEW = 3;
  localparam int unsigned WAIT_SETTLE = 4;
  localparam int unsigned MODE_WAIT_EN = 0;
  localparam int unsigned MODE_INIT_VOLT = 1;
  localparam int unsigned MODE_INIT_CLOCK = 2;
  localparam int unsigned MODE_RUN = 3;

  // Induction helpers, proved together with the safety rule and checked from
  // the cycle after the first reset, because the block starts in any state
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail_helper
    logic [1:0] mode;
    logic [2:0] hs_state;
    timer_t hs_age;
    logic [2:0] wait_state;
    logic requested;
    logic vreg_fault;
    logic reissue;
    logic pend_up;
    logic model_up;
    vcode_t setpoint;
    vcode_t vfloor;
    vcode_t pend_target;
    vcode_t pend_start;
    vcode_t model_target;
    vcode_t distance;
    logic [VCODE_W+1:0] distance_x3;
    volt_t rem;
    volt_t floor_volt;
    volt_t model_volt;

    assign mode = u_dut.g_rail[rail].u_rail.mode;
    assign hs_state = u_dut.g_rail[rail].u_vreg_channel.u_handshake.hs_state;
    assign hs_age = u_dut.g_rail[rail].u_vreg_channel.u_handshake.age;
    assign wait_state = u_dut.g_rail[rail].u_vreg_channel.wait_state;
    assign requested = u_dut.g_rail[rail].u_vreg_channel.u_handshake.requested;
    assign reissue = u_dut.g_rail[rail].u_vreg_channel.u_handshake.reissue;
    assign vreg_fault = u_dut.g_rail[rail].u_vreg_channel.u_handshake.fault;
    assign pend_up = u_dut.g_rail[rail].u_vreg_channel.pend_up;
    assign model_up = u_dut.g_rail[rail].u_vreg_channel.model_up;
    assign setpoint = u_dut.g_rail[rail].u_vreg_channel.setpoint;
    assign vfloor = u_dut.g_rail[rail].u_vreg_channel.vfloor;
    assign pend_target = u_dut.g_rail[rail].u_vreg_channel.pend_target;
    assign pend_start = u_dut.g_rail[rail].u_vreg_channel.pend_start;
    assign model_target = u_dut.g_rail[rail].u_vreg_channel.model_target;
    assign distance = u_dut.g_rail[rail].u_vreg_channel.distance;
    assign distance_x3 = u_dut.g_rail[rail].u_vreg_channel.distance_x3;
    assign rem = u_dut.g_rail[rail].u_vreg_channel.rem;
    assign floor_volt = volt_t'(vfloor) * volt_t'(VOLT_PER_CODE);
    assign model_volt = volt_t'(model_target) * volt_t'(VOLT_PER_CODE);

    // Handshake state
    always_comb
      if (!first) begin
        assert (hs_state <= 3'(HS_GUARD_HELD));
        assert (wait_state <= 3'(WAIT_SETTLE));
        assert (vreg_req[rail] == (hs_state == 3'(HS_REQ)));
        assert (!vreg_req[rail] || requested);
        assert (!reissue || requested);
        if (!requested) assert ((vfloor == '0) && (wait_state == 3'(WAIT_IDLE)));
      end

    // A request cut short by a reset is finished before the guard lets the channel request
    always_comb
      if (!first && vcut_pending[rail]) begin
        assert ((vcut_age[rail] >= timer_t'(2)) && ((vcut_age[rail] <= vreg_limit) || (vcut_age[rail] == timer_t'(2))));
        assert ((hs_state == 3'(HS_GUARD)) && (hs_age < vcut_age[rail]));
        assert (!requested && !vreg_fault && !u_dut.g_rail[rail].u_rail.vreg_sent);
        assert ((mode == 2'(MODE_WAIT_EN)) || (mode == 2'(MODE_INIT_VOLT)));
      end

    // Rail floor against the modelled regulator
    always_comb
      if (!first) begin
        assert (vfloor <= setpoint);
        assert (vreg_taken[rail] >= vfloor);
        assert (volt[rail] >= floor_volt);
      end

    // Slew wait against the modelled regulator
    always_comb
      if (!first) begin
        if (wait_state != 3'(WAIT_IDLE)) begin
          assert (hs_state != 2'(HS_REQ));
          assert (vreg_taken[rail] == pend_target);
          assert (setpoint == pend_target);
          if (pend_up)
            assert ((pend_start == vfloor) && (pend_target > vfloor));
            else assert (pend_target == vfloor);
        end
        if ((wait_state == 3'(WAIT_LOAD)) && pend_up) begin
          assert (distance == pend_target - pend_start);
        end
        if (wait_state == 3'(WAIT_LOAD)) begin
          assert (distance_x3 == {2'b00, distance} + {1'b0, distance, 1'b0});
        end
        if ((wait_state == 3'(WAIT_SLEW)) || (wait_state == 3'(WAIT_SETTLE))) begin
          assert ((model_target == pend_target) && (model_up == pend_up));
        end
        if ((wait_state == 3'(WAIT_SLEW)) && model_up) begin
          assert (({1'b0, volt[rail]} + {1'b0, rem}) >= {1'b0, model_volt});
        end
        if ((wait_state == 3'(WAIT_SETTLE)) && model_up) assert (volt[rail] >= model_volt);
      end

    // Initialization steps
    always_comb
      if (!first) begin
        if (mode == 2'(MODE_WAIT_EN)) begin
          assert (!requested && (hs_state != 3'(HS_REQ)) && (wait_state == 3'(WAIT_IDLE)));
        end
        if (((mode == 2'(MODE_INIT_VOLT)) || (mode == 2'(MODE_INIT_CLOCK))) && requested) begin
          assert (setpoint == op_vmin[TOP_LEVEL]);
        end
        if (mode == 2'(MODE_INIT_CLOCK)) assert (vfloor >= op_vmin[TOP_LEVEL]);
      end

    for (genvar index = 0; index < RAIL_CORES; index++) begin : g_core_helper
      localparam int unsigned CORE = rail * RAIL_CORES + index;

      logic [2:0] clk_state;
      timer_t clk_age;
      logic clk_requested;
      logic clk_reissue;
      logic clk_fault;
      logic init_sent;
      level_t last_req;
      level_t ceiling;

      assign clk_state = u_dut.g_clk[CORE].u_clk_channel.u_handshake.hs_state;
      assign clk_age = u_dut.g_clk[CORE].u_clk_channel.u_handshake.age;
      assign clk_requested = u_dut.g_clk[CORE].u_clk_channel.u_handshake.requested;
      assign clk_reissue = u_dut.g_clk[CORE].u_clk_channel.u_handshake.reissue;
      assign clk_fault = u_dut.g_clk[CORE].u_clk_channel.u_handshake.fault;
      assign init_sent = u_dut.g_rail[rail].u_rail.init_sent[index];
      assign last_req = u_dut.g_clk[CORE].u_clk_channel.last_req;
      assign ceiling = u_dut.g_clk[CORE].u_clk_channel.ceiling;

      // Core ceiling against the modelled clock generator
      always_comb
        if (!first) begin
          assert (clk_state <= 3'(HS_GUARD_HELD));
          assert (clkgen_req[CORE] == (clk_state == 3'(HS_REQ)));
          if (!clk_requested) assert ((ceiling == level_t'(TOP_LEVEL)) && (last_req == ceiling));
          assert (!clkgen_req[CORE] || clk_requested);
          assert (!clk_reissue || clk_requested);
          assert (!clk_requested || (clkgen_code[CORE] == clk_code_t'(last_req)));
          assert (last_req <= ceiling);
          assert (core_level[CORE] <= ceiling);
          assert (vreg_taken[rail] >= op_vmin[core_level[CORE]]);
        end

      // Only level 0 before the clock step, then the rail floor covers the ceiling
      always_comb
        if (!first) begin
          if (mode == 2'(MODE_WAIT_EN)) begin
            assert (!clk_requested && (clk_state != 3'(HS_REQ)));
          end else if (mode == 2'(MODE_INIT_VOLT)) begin
            assert (!clk_requested || (last_req == '0));
          end else begin
            assert (op_vmin[ceiling] <= vfloor);
          end
        end

      // Cut requests: the guard holds the channel, and every level the core may finish at is
      // covered by every code the rail may finish at
      always_comb
        if (!first) begin
          if (vcut_pending[rail]) assert (op_vmin[core_level[CORE]] <= vcut_code[rail]);
          if (ccut_pending[CORE]) begin
            assert ((ccut_age[CORE] >= timer_t'(2)) && ((ccut_age[CORE] <= clk_limit) || (ccut_age[CORE] == timer_t'(2))));
            assert ((clk_state == 3'(HS_GUARD)) && (clk_age < ccut_age[CORE]));
            assert (!clk_requested && !clk_fault && !init_sent);
            assert (mode != 2'(MODE_RUN));
            assert (op_vmin[ccut_level[CORE]] <= vreg_taken[rail]);
            assert (volt[rail] >= volt_t'(op_vmin[ccut_level[CORE]]) * volt_t'(VOLT_PER_CODE));
            if (vcut_pending[rail]) assert (op_vmin[ccut_level[CORE]] <= vcut_code[rail]);
          end
        end
    end
  end
`endif

endmodule
