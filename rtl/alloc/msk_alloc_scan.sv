// Allocator demand scan

module msk_alloc_scan
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input power_t demand_price[NUM_CORES],
    input power_t floor_price[NUM_CORES],
    input power_t hold_price[NUM_CORES],
    input power_t raise_price[NUM_CORES],
    input power_t cut_price[NUM_CORES],
    input power_t window_power[NUM_CORES],
    input power_t previous_power[NUM_CORES],
    input class_t class_id[NUM_CORES],
    input level_t ceiling[NUM_CORES],
    input logic [NUM_CORES-1:0] can_raise,
    input logic [NUM_CORES-1:0] can_cut,
    input logic [NUM_CORES-1:0] raise_lifts,
    input logic hold,

    output logic busy,
    output demand_entry_t bank[NUM_CORES],
    output level_t bank_ceiling[NUM_CORES],
    output key_t demand_total,
    output key_t hold_total,
    output power_t cheap_raise,
    output logic [POWER_W+$clog2(NUM_CORES/NUM_RAILS)-1:0] rail_hold[NUM_RAILS],
    output logic [DEMAND_RECIP_W-1:0] demand_recip,
    output logic [DEMAND_SHIFT_W-1:0] demand_shift
);

  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned LOCAL_W = $clog2(PER_RAIL);
  localparam int unsigned TREE_LEVELS = $clog2(NUM_CORES);
  localparam int unsigned TREE_W = POWER_W + TREE_LEVELS;
  localparam int unsigned RAIL_KEY_W = POWER_W + $clog2(NUM_CORES / NUM_RAILS);
  localparam int unsigned GRADIENT_W = POWER_W + 1;
  localparam int unsigned NEWTON_CYCLES = 11;  // msk_alloc_newton

  // Keys settle three cycles after the last core is issued, the reciprocal
  // after the sum tree and the Newton pipeline.
  localparam int unsigned KEYS_DONE = NUM_CORES + 3;
  localparam int unsigned RECIP_DONE = 1 + TREE_LEVELS + NEWTON_CYCLES;
  localparam int unsigned SCAN_LEN = (KEYS_DONE > RECIP_DONE) ? KEYS_DONE : RECIP_DONE;
  localparam int unsigned STEP_W = $clog2(SCAN_LEN + 1);
  localparam logic [CORE_W-1:0] LAST_CORE = CORE_W'(NUM_CORES - 1);

  typedef logic [GRADIENT_W-1:0] gradient_t;

  if (NUM_CORES > (1 << RANK_W) || TREE_W > KEY_W) begin : g_bad_size
    $error("core count does not fit the rank and key widths");
  end

  // Count the cycles of a scan and issue its cores
  logic [STEP_W-1:0] step;
  logic swap;
  logic issuing;
  logic [CORE_W-1:0] issue_core;
  logic scan_valid;
  logic term_valid;

  assign swap = (step == STEP_W'(SCAN_LEN)) && !hold;
  assign busy = step != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
      issuing <= 1'b0;
      issue_core <= '0;
      scan_valid <= 1'b0;
      term_valid <= 1'b0;
    end else begin
      if (start) begin
        step <= STEP_W'(1);
      end else if (swap) begin
        step <= '0;
      end else if (busy && step != STEP_W'(SCAN_LEN)) begin
        step <= step + STEP_W'(1);
      end

      if (start) begin
        issuing <= 1'b1;
        issue_core <= '0;
      end else if (issuing) begin
        issuing <= issue_core != LAST_CORE;
        issue_core <= issue_core + CORE_W'(1);
      end

      scan_valid <= issuing;
      term_valid <= scan_valid;
    end
  end

  // Compare two prices by parts, so that a clamp need not wait for the
  // borrow out of a subtraction, which ripples through every bit
  localparam int unsigned COMPARE_PARTS = 4;
  localparam int unsigned COMPARE_PART_W = POWER_W / COMPARE_PARTS;

  function automatic logic below(power_t left, power_t right);
    logic result = 1'b0;
    for (int part = 0; part < COMPARE_PARTS; part++) begin
      automatic logic [COMPARE_PART_W-1:0] left_part = left[part*COMPARE_PART_W+:COMPARE_PART_W];
      automatic logic [COMPARE_PART_W-1:0] right_part = right[part*COMPARE_PART_W+:COMPARE_PART_W];
      result = (left_part < right_part) || (left_part == right_part && result);
    end
    return result;
  endfunction

  // Clamp a price difference at zero
  function automatic power_t positive(power_t minuend, power_t subtrahend);
    return below(minuend, subtrahend) ? '0 : minuend - subtrahend;
  endfunction

  // Take the per-core values in the start cycle
  power_t demand[NUM_CORES];
  power_t hold_step[NUM_CORES];
  power_t raise_step[NUM_CORES];
  power_t saving[NUM_CORES];
  power_t raise_cost[NUM_CORES];
  class_t class_copy[NUM_CORES];
  level_t ceiling_copy[NUM_CORES];
  logic [NUM_CORES-1:0] raise_copy;
  logic [NUM_CORES-1:0] cut_copy;
  logic [NUM_CORES-1:0] level_copy;
  power_t power_copy[NUM_CORES];
  gradient_t gradient[NUM_CORES];

  // Take cu and sv from differences of the raw prices, so that no second
  // subtraction follows the clamps. With every price at or above the floor
  // price, hu - hh = qu - qh and hh - hd = qh - qd, and a clamped term
  // leaves either 0 or the unclamped one.
  always_ff @(posedge clk) begin
    if (start) begin
      raise_copy <= can_raise;
      cut_copy   <= can_cut;
      level_copy <= can_raise & ~raise_lifts;
      for (int c = 0; c < NUM_CORES; c++) begin
        automatic logic hold_under = below(hold_price[c], floor_price[c]);
        automatic logic raise_under = below(raise_price[c], floor_price[c]);
        automatic logic cut_under = below(cut_price[c], floor_price[c]);

        demand[c] <= positive(demand_price[c], floor_price[c]);
        hold_step[c] <= positive(hold_price[c], floor_price[c]);
        raise_step[c] <= positive(raise_price[c], floor_price[c]);

        if (hold_under) begin
          saving[c] <= '0;
        end else if (cut_under) begin
          saving[c] <= hold_price[c] - floor_price[c];
        end else begin
          saving[c] <= positive(hold_price[c], cut_price[c]);
        end

        if (raise_under) begin
          raise_cost[c] <= '0;
        end else if (hold_under) begin
          raise_cost[c] <= raise_price[c] - floor_price[c];
        end else begin
          raise_cost[c] <= positive(raise_price[c], hold_price[c]);
        end

        class_copy[c] <= class_id[c];
        ceiling_copy[c] <= ceiling[c];
        power_copy[c] <= window_power[c];
        gradient[c] <= {1'b0, window_power[c]} - {1'b0, previous_power[c]};
      end
    end
  end

  // Broadcast one core per cycle to every unit. The demand and the cost fall
  // to 0 between scans, so that the units add them without an enable, whose
  // select would reach every key bit of the bank. Each group of units takes
  // its own copy of the broadcast, so that no register drives the whole bank,
  // and the copies are kept apart because synthesis joins equal registers.
  localparam int unsigned GROUP_UNITS = 8;
  localparam int unsigned COPIES = (NUM_CORES + GROUP_UNITS - 1) / GROUP_UNITS;

  (* keep *) logic [CORE_W-1:0] scan_core[COPIES];
  (* keep *) power_t scan_demand[COPIES];
  (* keep *) class_t scan_class[COPIES];
  (* keep *) power_t scan_power[COPIES];
  (* keep *) gradient_t scan_gradient[COPIES];
  (* keep *) logic scan_raise[COPIES];
  (* keep *) logic scan_cut[COPIES];
  (* keep *) power_t term_cost[COPIES];
  (* keep *) power_t term_saving[COPIES];
  power_t scan_cost;
  power_t scan_saving;
  power_t scan_held;
  logic [NUM_RAILS-1:0] scan_rail;
  logic scan_level;

  always_ff @(posedge clk) begin
    scan_cost   <= '0;
    scan_saving <= '0;
    scan_held   <= '0;
    scan_rail   <= '0;
    scan_level  <= 1'b0;
    if (issuing) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        scan_rail[r] <= issue_core[CORE_W-1:LOCAL_W] == (CORE_W - LOCAL_W)'(r);
      end
      scan_held   <= hold_step[issue_core];
      scan_level  <= level_copy[issue_core];
      scan_cost   <= raise_cost[issue_core];
      scan_saving <= saving[issue_core];
    end
  end

  always_ff @(posedge clk) begin
    for (int copy = 0; copy < COPIES; copy++) begin
      scan_demand[copy] <= '0;
      if (issuing) begin
        scan_core[copy] <= issue_core;
        scan_demand[copy] <= demand[issue_core];
        scan_class[copy] <= class_copy[issue_core];
        scan_power[copy] <= power_copy[issue_core];
        scan_gradient[copy] <= gradient[issue_core];
        scan_raise[copy] <= raise_copy[issue_core];
        scan_cut[copy] <= cut_copy[issue_core];
      end
      term_cost[copy]   <= scan_cost;
      term_saving[copy] <= scan_saving;
    end
  end

  // Accumulate the keys and ranks of every core
  key_t equal_key[NUM_CORES];
  key_t priority_key[NUM_CORES];
  logic [RAIL_KEY_W-1:0] rail_key[NUM_CORES];
  key_t power_key[NUM_CORES];
  key_t gradient_key[NUM_CORES];
  key_t power_cut_key[NUM_CORES];
  key_t gradient_cut_key[NUM_CORES];
  rank_t power_rank[NUM_CORES];
  rank_t power_cut_rank[NUM_CORES];
  rank_t gradient_rank[NUM_CORES];
  rank_t gradient_cut_rank[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_unit
    msk_alloc_scan_unit #(
        .NUM_CORES(NUM_CORES),
        .NUM_RAILS(NUM_RAILS),
        .CORE(c)
    ) u_unit (
        .clk(clk),
        .clear(start),
        .own_demand(demand[c]),
        .own_class(class_copy[c]),
        .own_power(power_copy[c]),
        .own_gradient(gradient[c]),
        .own_raise(raise_copy[c]),
        .own_cut(cut_copy[c]),
        .scan_core(scan_core[c/GROUP_UNITS]),
        .scan_demand(scan_demand[c/GROUP_UNITS]),
        .scan_class(scan_class[c/GROUP_UNITS]),
        .scan_power(scan_power[c/GROUP_UNITS]),
        .scan_gradient(scan_gradient[c/GROUP_UNITS]),
        .scan_raise(scan_raise[c/GROUP_UNITS]),
        .scan_cut(scan_cut[c/GROUP_UNITS]),
        .term_valid(term_valid),
        .term_cost(term_cost[c/GROUP_UNITS]),
        .term_saving(term_saving[c/GROUP_UNITS]),
        .equal_key(equal_key[c]),
        .priority_key(priority_key[c]),
        .rail_key(rail_key[c]),
        .power_key(power_key[c]),
        .gradient_key(gradient_key[c]),
        .power_cut_key(power_cut_key[c]),
        .gradient_cut_key(gradient_cut_key[c]),
        .power_rank(power_rank[c]),
        .power_cut_rank(power_cut_rank[c]),
        .gradient_rank(gradient_rank[c]),
        .gradient_cut_rank(gradient_cut_rank[c])
    );
  end

  // Find the cheapest raise that lifts no rail, and sum the held prices of
  // every rail, one core per cycle
  power_t cheap_acc;
  logic [RAIL_KEY_W-1:0] rail_hold_acc[NUM_RAILS];

  always_ff @(posedge clk) begin
    if (start) begin
      cheap_acc <= '1;
      for (int r = 0; r < NUM_RAILS; r++) rail_hold_acc[r] <= '0;
    end else begin
      if (scan_level && scan_cost < cheap_acc) cheap_acc <= scan_cost;
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (scan_rail[r]) begin
          rail_hold_acc[r] <= rail_hold_acc[r] + RAIL_KEY_W'(scan_held);
        end
      end
    end
  end

  // Sum the demands and holds, and invert the demand total
  logic [TREE_W-1:0] demand_sum;
  logic [TREE_W-1:0] hold_sum;
  logic [DEMAND_RECIP_W-1:0] recip;
  logic [DEMAND_SHIFT_W-1:0] recip_shift;

  msk_alloc_scan_tree #(
      .COUNT(NUM_CORES),
      .IN_W (POWER_W)
  ) u_demand_sum (
      .clk(clk),
      .in_value(demand),
      .total(demand_sum)
  );

  msk_alloc_scan_tree #(
      .COUNT(NUM_CORES),
      .IN_W (POWER_W)
  ) u_hold_sum (
      .clk(clk),
      .in_value(hold_step),
      .total(hold_sum)
  );

  msk_alloc_newton u_newton (
      .clk  (clk),
      .total(KEY_W'(demand_sum)),
      .recip(recip),
      .shift(recip_shift)
  );

  // Copy the shadow bank into the bank in force
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        bank[c] <= '0;
        bank_ceiling[c] <= '0;
      end
      demand_total <= '0;
      hold_total   <= '0;
      cheap_raise  <= '0;
      for (int r = 0; r < NUM_RAILS; r++) rail_hold[r] <= '0;
      demand_recip <= '0;
      demand_shift <= '0;
    end else if (swap) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        bank[c] <= '{
            demand: demand[c],
            hold: hold_step[c],
            raise: raise_step[c],
            saving: saving[c],
            class_id: class_copy[c],
            equal_key: equal_key[c],
            priority_key: priority_key[c],
            rail_key: KEY_W'(rail_key[c]),
            power_key: power_key[c],
            gradient_key: gradient_key[c],
            power_cut_key: power_cut_key[c],
            gradient_cut_key: gradient_cut_key[c],
            power_rank: power_rank[c],
            power_cut_rank: power_cut_rank[c],
            gradient_rank: gradient_rank[c],
            gradient_cut_rank: gradient_cut_rank[c],
            can_raise: raise_copy[c],
            can_cut: cut_copy[c]
        };
        bank_ceiling[c] <= ceiling_copy[c];
      end
      demand_total <= KEY_W'(demand_sum);
      hold_total   <= KEY_W'(hold_sum);
      cheap_raise  <= cheap_acc;
      rail_hold    <= rail_hold_acc;
      demand_recip <= recip;
      demand_shift <= recip_shift;
    end
  end

endmodule
