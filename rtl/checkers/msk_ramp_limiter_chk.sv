// Ramp limiter checker, one rail

module msk_ramp_limiter_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_REQ = 24,
    parameter int unsigned NUM_GROUPS = 3,
    parameter int unsigned NUM_SLOTS = 15
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,

    input logic   [NUM_REQ-1:0] req,
    input level_t [NUM_REQ-1:0] from_level,
    input level_t [NUM_REQ-1:0] to_level,
    input logic   [NUM_REQ-1:0] full,
    input logic   [NUM_REQ-1:0] grant,

    input logic [RAMP_CONC_W-1:0] limit,
    input rail_current_t size,
    input current_t rate,
    input timer_t hold_time,
    input timer_t age_limit,
    input current_t [NUM_LEVELS-1:0] ramp_step,

    input rail_current_t tokens,
    input logic [RAMP_CONC_W-1:0] active,
    input logic [NUM_GROUPS-1:0] charge_group,
    input current_t [NUM_GROUPS-1:0] group_step,
    input timer_t [NUM_SLOTS-1:0] slot_remaining
);

  typedef longint unsigned wide_t;

  localparam wide_t NEVER = '1;

  // Smallest q with q * den >= num, by restoring division
  function automatic wide_t ceil_quotient(wide_t num, wide_t den);
    wide_t quotient;
    wide_t remainder;
    quotient  = 0;
    remainder = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      remainder = (remainder << 1) | wide_t'(num[bit_index]);
      if (remainder >= den) begin
        remainder = remainder - den;
        quotient[bit_index] = 1'b1;
      end
    end
    return (remainder != 0) ? quotient + 1 : quotient;
  endfunction

  // Largest q with q * den <= num, by restoring division
  // A divide operator would give x for a zero divisor, which synthesis refuses.
  function automatic wide_t floor_quotient(wide_t num, wide_t den);
    wide_t quotient;
    wide_t remainder;
    quotient  = 0;
    remainder = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      remainder = (remainder << 1) | wide_t'(num[bit_index]);
      if (remainder >= den) begin
        remainder = remainder - den;
        quotient[bit_index] = 1'b1;
      end
    end
    return quotient;
  endfunction

  // Grant latency bound of the chapter for all requesters at once
  function automatic wide_t latency_bound(wide_t slots, wide_t bucket, wide_t refill,
                                          wide_t slot_time, wide_t step_max);
    wide_t needed;
    wide_t refill_cycles;
    wide_t gap;
    wide_t slot_wait;
    wide_t first;
    wide_t per_slot_rounds;
    wide_t rest;
    needed = (step_max < bucket) ? step_max : bucket;
    if (needed == 0) begin
      refill_cycles = 0;
    end else if (refill == 0) begin
      return NEVER;
    end else begin
      refill_cycles = ceil_quotient(needed, refill);
    end
    gap = 2 + ((refill_cycles > 1) ? refill_cycles : 1);
    slot_wait = (slot_time + 3 > slots * gap) ? slot_time + 3 - slots * gap : 0;
    first = (refill_cycles > slot_time) ? refill_cycles : slot_time;
    first = (first > 2) ? first : 2;
    per_slot_rounds = 0;
    rest = wide_t'(NUM_REQ) - 1;
    for (int unsigned n = 1; n < NUM_REQ; n++) begin
      if (rest >= slots) begin
        rest = rest - slots;
        per_slot_rounds++;
      end
    end
    return 2 + first + (wide_t'(NUM_REQ) - 1) * gap + per_slot_rounds * slot_wait;
  endfunction

  // Grant latency bound of the chapter for every request
  function automatic wide_t request_bound(wide_t slots, wide_t bucket, wide_t refill,
                                          wide_t slot_time, wide_t age_cycles, wide_t step_max);
    wide_t needed;
    wide_t refill_cycles;
    wide_t fill_cycles;
    wide_t gap;
    wide_t slot_wait;
    wide_t aged;
    wide_t first;
    needed = (step_max < bucket) ? step_max : bucket;
    if ((needed != 0 || bucket != 0) && refill == 0) return NEVER;
    refill_cycles = (needed == 0) ? 0 : ceil_quotient(needed, refill);
    fill_cycles = (bucket == 0) ? 0 : ceil_quotient(bucket, refill);
    gap = 2 + ((refill_cycles > 1) ? refill_cycles : 1);
    slot_wait = (slot_time + 3 > slots * gap) ? slot_time + 3 - slots * gap : 0;
    aged = (age_cycles + 1 > 2) ? age_cycles + 1 : 2;
    first = (fill_cycles + 1 > slot_time + 2) ? fill_cycles + 1 : slot_time + 2;
    return 2 + aged + first + (wide_t'(NUM_REQ) - 1) * gap +
        floor_quotient(wide_t'(NUM_REQ) - 1, slots) * slot_wait;
  endfunction

  logic live_q;
  logic [NUM_REQ-1:0] pending;
  logic [NUM_REQ-1:0] waiting_q;
  logic [NUM_REQ-1:0] withdrawn;
  logic [NUM_REQ-1:0] rested_q;
  wide_t step_max;
  wide_t bound;
  wide_t every_bound;
  wide_t slots_used;

  always_comb begin
    step_max = 0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (wide_t'(ramp_step[l]) > step_max) begin
        step_max = wide_t'(ramp_step[l]);
      end
    end
    bound =
        latency_bound(wide_t'(limit), wide_t'(size), wide_t'(rate), wide_t'(hold_time), step_max);
    slots_used = (limit == 0) ? 1 : wide_t'(limit);
    every_bound = request_bound(slots_used, wide_t'(size), wide_t'(rate), wide_t'(hold_time),
                                wide_t'(age_limit), step_max);
  end

  assign pending = req & ~grant;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
  end

  // Find the requests dropped without a grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      rested_q  <= '0;
    end else begin
      waiting_q <= pending;
      rested_q  <= withdrawn;
    end
  end

  assign withdrawn = waiting_q & ~req;

  // Handshake
  for (genvar k = 0; k < NUM_REQ; k++) begin : g_req
    no_grant_without_request :
    assert property (@(posedge clk) disable iff (!rst_n) grant[k] |-> req[k]);

    request_stable :
    assert property (@(posedge clk) disable iff (!rst_n) req[k] && !grant[k] |=> !req[k] || $stable(
        from_level[k]
    ) && $stable(
        to_level[k]
    ) && $stable(
        full[k]
    ));

    request_drops :
    assert property (@(posedge clk) disable iff (!rst_n) grant[k] |=> !req[k]);

    withdrawal_rests :
    assert property (@(posedge clk) disable iff (!rst_n) rested_q[k] |-> !req[k]);
  end

  // One grant per rail, then two cycles without
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) |grant |=> grant == '0 ##1 grant == '0);

  // Slots
  logic [RAMP_CONC_W-1:0] active_prev;
  logic [RAMP_CONC_W-1:0] limit_d1;
  logic [RAMP_CONC_W-1:0] limit_d2;
  logic [RAMP_CONC_W-1:0] limit_d3;

  always_ff @(posedge clk) begin
    active_prev <= active;
    limit_d1 <= limit;
    limit_d2 <= limit_d1;
    limit_d3 <= limit_d2;
  end

  slot_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q && active > active_prev |-> active == active_prev + 1'b1 && active <= limit_d3);

  // Tokens follow the charge and refill exactly
  wide_t charge;
  wide_t left;
  wide_t tokens_next;
  wide_t tokens_expected;
  rail_current_t size_d1;

  always_comb begin
    charge = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (charge_group[g]) begin
        charge = wide_t'(group_step[g]);
      end
    end
    left = (wide_t'(tokens) > charge) ? wide_t'(tokens) - charge : 0;
    left = left + wide_t'(rate);
    tokens_next = (left > wide_t'(size)) ? wide_t'(size) : left;
  end

  always_ff @(posedge clk) begin
    tokens_expected <= tokens_next;
    size_d1 <= size;
  end

  tokens_exact :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> wide_t'(tokens) == tokens_expected);

  tokens_within_size :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> tokens <= size_d1);

  charge_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) |charge_group |-> |(grant & req));

  grant_with_charge :
  assert property (@(posedge clk) disable iff (!rst_n) |grant |-> |charge_group);

  logic granted_prev_q;

  always_ff @(posedge clk) begin
    granted_prev_q <= |grant;
  end

  slot_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q && active > active_prev |-> granted_prev_q);

  // Reset leaves the buckets empty, and a reset of the block alone every slot busy
  logic all_slots_longest;

  always_comb begin
    all_slots_longest = 1'b1;
    for (int j = 0; j < NUM_SLOTS; j++) begin
      if (slot_remaining[j] != '1) all_slots_longest = 1'b0;
    end
  end

  bucket_empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> tokens == '0);

  slots_busy_after_warm_reset :
  assert property (@(posedge clk)
    !rst_n && warm_rst |=> all_slots_longest && active == RAMP_CONC_W'(NUM_SLOTS));

  slots_free_after_cold_reset :
  assert property (@(posedge clk) !rst_n && !warm_rst |=> active == '0);

  // Bounded latency for requests raised together on an idle rail
  logic pending_prev_q;
  logic [NUM_REQ-1:0] armed_q;
  logic [NUM_REQ-1:0] granted_q;
  logic broken_q;
  wide_t age_q;
  wide_t bound_q;

  logic start;
  logic slots_settled;
  logic config_changed;
  logic [NUM_REQ-1:0] armed;
  logic [NUM_REQ-1:0] granted;
  logic broken;
  wide_t age;

  logic [RAMP_CONC_W-1:0] limit_prev;
  rail_current_t size_prev;
  current_t rate_prev;
  timer_t hold_prev;
  timer_t age_prev;
  current_t [NUM_LEVELS-1:0] step_prev;

  always_ff @(posedge clk) begin
    limit_prev <= limit;
    size_prev  <= size;
    rate_prev  <= rate;
    hold_prev  <= hold_time;
    age_prev   <= age_limit;
    step_prev  <= ramp_step;
  end

  always_comb begin
    slots_settled = 1'b1;
    for (int j = 0; j < NUM_SLOTS; j++) begin
      if (slot_remaining[j] > hold_time) begin
        slots_settled = 1'b0;
      end
    end
    config_changed = live_q && (limit != limit_prev || size != size_prev || rate != rate_prev ||
                                hold_time != hold_prev || age_limit != age_prev ||
                                ramp_step != step_prev);
    start = (|pending) && !pending_prev_q;
    armed = start ? pending : armed_q;
    granted = start ? '0 : granted_q;
    age = start ? 0 : age_q;
    broken = start ? (!slots_settled || bound == NEVER || wide_t'(age_limit) < bound) :
        (broken_q || config_changed || (|(grant & granted_q)) || (|withdrawn));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_prev_q <= 1'b0;
      armed_q <= '0;
      granted_q <= '0;
      broken_q <= 1'b1;
      age_q <= 0;
      bound_q <= 0;
    end else begin
      pending_prev_q <= |pending;
      armed_q <= armed & ~grant;
      granted_q <= granted | grant;
      broken_q <= broken;
      age_q <= (age == NEVER) ? age : age + 1;
      bound_q <= start ? bound : bound_q;
    end
  end

  for (genvar k = 0; k < NUM_REQ; k++) begin : g_bound
    granted_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      armed[k] && pending[k] && !broken |-> age < (start ? bound : bound_q));
  end

  // Bounded latency for every request, whatever the traffic
  logic  [NUM_REQ-1:0] req_prev_q;
  logic  [NUM_REQ-1:0] counted_q;
  wide_t [NUM_REQ-1:0] wait_q;
  logic  [NUM_REQ-1:0] raised;
  logic  [NUM_REQ-1:0] counted;
  wide_t [NUM_REQ-1:0] waited;
  wide_t [NUM_REQ-1:0] withdrawals_q;
  wide_t [NUM_REQ-1:0] withdrawals;
  wide_t withdrawn_now;

  // Each withdrawal on the rail lengthens the bound by two cycles
  always_comb begin
    withdrawn_now = 0;
    for (int k = 0; k < NUM_REQ; k++) begin
      withdrawn_now = withdrawn_now + wide_t'(withdrawn[k]);
    end
    raised = req & ~req_prev_q;
    for (int k = 0; k < NUM_REQ; k++) begin
      counted[k] = raised[k] ? (slots_settled && !config_changed) :
          (counted_q[k] && !config_changed);
      waited[k] = raised[k] ? 0 : wait_q[k];
      withdrawals[k] = raised[k] ? 0 : withdrawals_q[k] + withdrawn_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_prev_q <= '0;
      counted_q <= '0;
      wait_q <= '0;
      withdrawals_q <= '0;
    end else begin
      req_prev_q <= req & ~grant;
      counted_q  <= counted & req & ~grant;
      for (int k = 0; k < NUM_REQ; k++) begin
        wait_q[k] <= waited[k] + 1;
        withdrawals_q[k] <= withdrawals[k];
      end
    end
  end

  for (genvar k = 0; k < NUM_REQ; k++) begin : g_every
    granted_within_request_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      req[k] && counted[k] && every_bound != NEVER |-> waited[k] <= every_bound + 2 * withdrawals[k]);
  end

endmodule

bind msk_ramp_rail msk_ramp_limiter_chk #(
    .NUM_REQ(NUM_REQ),
    .NUM_GROUPS(NUM_GROUPS)
) u_ramp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .warm_rst(warm_rst),
    .req(req),
    .from_level(from_level),
    .to_level(to_level),
    .full(full),
    .grant(grant),
    .limit(limit),
    .size(size),
    .rate(rate),
    .hold_time(hold_time),
    .age_limit(age_limit),
    .ramp_step(ramp_step),
    .tokens(tokens),
    .active(active),
    .charge_group(charge_group),
    .group_step(pick_step),
    .slot_remaining(u_slots.remaining_q)
);
