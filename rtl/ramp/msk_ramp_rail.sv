// Ramp arbitration of one rail

module msk_ramp_rail
  import msk_pkg::*;
#(
    parameter int unsigned RAIL_CORES = 8,
    parameter int unsigned NUM_GROUPS = 3,
    localparam int unsigned NUM_REQ = NUM_GROUPS * RAIL_CORES
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,

    // Requests in class order, RAIL_CORES per class
    input  logic   [NUM_REQ-1:0] req,
    input  level_t [NUM_REQ-1:0] from_level,
    input  level_t [NUM_REQ-1:0] to_level,
    input  logic   [NUM_REQ-1:0] full,
    output logic   [NUM_REQ-1:0] grant,

    // Configuration
    input logic [RAMP_CONC_W-1:0] limit,
    input rail_current_t size,
    input current_t rate,
    input timer_t hold_time,
    input timer_t age_limit,
    input current_t [NUM_LEVELS-1:0] ramp_step,

    // State
    output rail_current_t tokens,
    output logic [RAMP_CONC_W-1:0] active,
    output logic [RAMP_WAIT_W-1:0] waiting,
    output timer_t longest_wait
);

  logic [NUM_REQ-1:0] candidate;
  logic [NUM_REQ-1:0] old;
  current_t [NUM_REQ-1:0] step;

  // Compare stage
  logic [NUM_REQ-1:0] fits;
  logic bucket_full;
  logic slot_free;
  logic [NUM_REQ-1:0] aged;
  logic any_aged;
  logic [NUM_REQ-1:0] eligible;
  logic [NUM_REQ-1:0] eligible_q;

  // Class picks
  logic [NUM_GROUPS-1:0] found;
  logic [NUM_GROUPS-1:0] found_ahead;
  logic [NUM_GROUPS-1:0][RAIL_CORES-1:0] pick;
  logic [NUM_GROUPS-1:0][RAIL_CORES-1:0] above;
  current_t [NUM_GROUPS-1:0] pick_step;

  // Final pick and pointer
  logic [NUM_GROUPS-1:0] win_group;
  logic [NUM_GROUPS-1:0] charge_group;
  logic grant_now;
  logic [NUM_REQ-1:0] grant_next;
  logic [NUM_REQ-1:0] grant_held;
  logic [NUM_REQ-1:0] mask_next;
  logic [NUM_GROUPS-1:0] pointer_group_q;
  logic [NUM_REQ-1:0] ahead_mask_q;

  msk_ramp_requests #(
      .NUM_REQ(NUM_REQ)
  ) u_requests (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .from_level(from_level),
      .to_level(to_level),
      .full(full),
      .grant(grant),
      .ramp_step(ramp_step),
      .candidate(candidate),
      .step(step)
  );

  // Check tokens and slots
  assign bucket_full = tokens >= size;
  assign slot_free   = active < limit;

  always_comb begin
    for (int k = 0; k < NUM_REQ; k++) begin
      fits[k] = RAIL_CURRENT_W'(step[k]) <= tokens;
    end
  end

  // Aged requests go first, each on a full bucket
  // Without this, small requests raised again after their grants keep the
  // tokens below a large step and overtake it for as long as they come.
  assign aged = candidate & old;
  assign any_aged = |aged;

  always_comb begin
    if (any_aged) begin
      eligible = aged & {NUM_REQ{bucket_full && slot_free}};
    end else begin
      eligible = candidate & (fits | {NUM_REQ{bucket_full}}) & {NUM_REQ{slot_free}};
    end
  end

  // A grant cancels the two decisions behind it, which did not see its charge
  always_ff @(posedge clk) begin
    if (!rst_n || grant_now) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible;
    end
  end

  // Pick within each class
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    msk_ramp_group_pick #(
        .WIDTH(RAIL_CORES)
    ) u_pick (
        .clk(clk),
        .rst_n(rst_n),
        .clear(grant_now),
        .eligible(eligible_q[g*RAIL_CORES+:RAIL_CORES]),
        .ahead_mask(ahead_mask_q[g*RAIL_CORES+:RAIL_CORES]),
        .step(step[g*RAIL_CORES+:RAIL_CORES]),
        .found(found[g]),
        .found_ahead(found_ahead[g]),
        .pick(pick[g]),
        .above(above[g]),
        .pick_step(pick_step[g])
    );
  end

  // Pick among the classes, starting at the pointer's class
  // The pointer's class is tried first for requesters at or after the
  // pointer and last for those before it.
  always_comb begin
    logic taken;
    taken = |(found_ahead & pointer_group_q);
    win_group = found_ahead & pointer_group_q;
    for (int n = 1; n <= NUM_GROUPS; n++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!taken && found[g] && pointer_group_q[(g+NUM_GROUPS-n)%NUM_GROUPS]) begin
          win_group[g] = 1'b1;
          taken = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      grant_next[g*RAIL_CORES+:RAIL_CORES] = pick[g] & {RAIL_CORES{win_group[g]}};
    end
  end

  // Grant only a winner that still requests
  // A winner that has withdrawn gets no grant, charge, slot or pointer move,
  // and the two decisions behind it go on.
  assign grant_held = grant_next & req & {NUM_REQ{rst_n}};

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      charge_group[g] = |grant_held[g*RAIL_CORES+:RAIL_CORES];
    end
  end

  assign grant_now = |charge_group;

  // Move the pointer past the winner
  // Reset acts as a grant to the last requester, so the search starts at 0.
  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (passed) begin
        mask_next[g*RAIL_CORES+:RAIL_CORES] = '1;
      end else if (win_group[g]) begin
        mask_next[g*RAIL_CORES+:RAIL_CORES] = above[g];
      end else begin
        mask_next[g*RAIL_CORES+:RAIL_CORES] = '0;
      end
      passed = passed || win_group[g];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_group_q <= NUM_GROUPS'(1) << (NUM_GROUPS - 1);
      ahead_mask_q <= '0;
    end else if (grant_now) begin
      pointer_group_q <= win_group;
      ahead_mask_q <= mask_next;
    end
  end

  // Charge the winner and take its slot
  msk_ramp_bucket #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_bucket (
      .clk(clk),
      .rst_n(rst_n),
      .size(size),
      .rate(rate),
      .charge_group(charge_group),
      .group_step(pick_step),
      .tokens(tokens)
  );

  msk_ramp_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .take(grant_now),
      .hold_time(hold_time),
      .active(active)
  );

  msk_ramp_wait #(
      .NUM_REQ(NUM_REQ)
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .grant(grant),
      .age_limit(age_limit),
      .old(old),
      .waiting(waiting),
      .longest_wait(longest_wait)
  );

  assign grant = grant_held;

endmodule
