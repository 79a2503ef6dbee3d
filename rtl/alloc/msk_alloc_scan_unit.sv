// Demand scan unit of one core

module msk_alloc_scan_unit
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned CORE = 0,
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned GRADIENT_W = POWER_W + 1,
    localparam int unsigned RAIL_KEY_W = POWER_W + $clog2(NUM_CORES / NUM_RAILS)
) (
    input logic clk,
    input logic clear,

    input power_t own_demand,
    input class_t own_class,
    input power_t own_power,
    input logic [GRADIENT_W-1:0] own_gradient,
    input logic own_raise,
    input logic own_cut,

    input logic [CORE_W-1:0] scan_core,
    input power_t scan_demand,
    input class_t scan_class,
    input power_t scan_power,
    input logic [GRADIENT_W-1:0] scan_gradient,
    input logic scan_raise,
    input logic scan_cut,

    input logic   term_valid,
    input power_t term_cost,
    input power_t term_saving,

    output key_t equal_key,
    output key_t priority_key,
    output logic [RAIL_KEY_W-1:0] rail_key,
    output key_t power_key,
    output key_t gradient_key,
    output key_t power_cut_key,
    output key_t gradient_cut_key,
    output rank_t power_rank,
    output rank_t power_cut_rank,
    output rank_t gradient_rank,
    output rank_t gradient_cut_rank
);

  localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS);
  localparam int unsigned POWER_ORDER_W = POWER_W + CORE_W;
  localparam int unsigned GRADIENT_ORDER_W = GRADIENT_W + POWER_ORDER_W;
  localparam logic [CORE_W-1:0] INDEX = CORE_W'(CORE);

  typedef logic [POWER_ORDER_W-1:0] power_order_t;
  typedef logic [GRADIENT_ORDER_W-1:0] gradient_order_t;

  // Flip the gradient's sign bit so that both order keys compare unsigned
  power_order_t own_power_order;
  power_order_t scan_power_order;
  gradient_order_t own_gradient_order;
  gradient_order_t scan_gradient_order;

  assign own_power_order = {own_power, INDEX};
  assign scan_power_order = {scan_power, scan_core};
  assign own_gradient_order = {
    ~own_gradient[GRADIENT_W-1], own_gradient[GRADIENT_W-2:0], own_power_order
  };
  assign scan_gradient_order = {
    ~scan_gradient[GRADIENT_W-1], scan_gradient[GRADIENT_W-2:0], scan_power_order
  };

  // Order by the raise or cut bit first, then by one shared compare of the
  // power or gradient key. A raise order puts the cores that can be raised
  // first, a cut order puts the cores that can be cut last.
  function automatic logic comes_first(logic scan_bit, logic own_bit, logic key_before);
    return (scan_bit == own_bit) ? key_before : (own_bit && !scan_bit);
  endfunction

  // Compare the order keys by parts, so that no compare ripples through a
  // whole key
  localparam int unsigned COMPARE_PART_W = 8;
  localparam int unsigned COMPARE_PARTS = (GRADIENT_ORDER_W + COMPARE_PART_W - 1) / COMPARE_PART_W;

  typedef logic [COMPARE_PARTS*COMPARE_PART_W-1:0] compare_t;

  function automatic logic below(compare_t left, compare_t right);
    logic result = 1'b0;
    for (int part = 0; part < COMPARE_PARTS; part++) begin
      automatic logic [COMPARE_PART_W-1:0] left_part = left[part*COMPARE_PART_W+:COMPARE_PART_W];
      automatic logic [COMPARE_PART_W-1:0] right_part = right[part*COMPARE_PART_W+:COMPARE_PART_W];
      result = (left_part < right_part) || (left_part == right_part && result);
    end
    return result;
  endfunction

  logic power_below;
  logic gradient_below;

  assign power_below = below(compare_t'(scan_power_order), compare_t'(own_power_order));
  assign gradient_below = below(compare_t'(scan_gradient_order), compare_t'(own_gradient_order));

  // Compare the scanned core with this one, and select the priority and rail
  // terms here, so that the key adds take them straight from registers
  power_t lesser;
  power_t priority_term;
  power_t rail_term;
  logic   self;
  logic   power_raise_before;
  logic   power_cut_before;
  logic   gradient_raise_before;
  logic   gradient_cut_before;

  always_ff @(posedge clk) begin
    automatic power_t least = (scan_demand < own_demand) ? scan_demand : own_demand;
    lesser <= least;
    if (scan_class < own_class) begin
      priority_term <= scan_demand;
    end else if (scan_class == own_class) begin
      priority_term <= least;
    end else begin
      priority_term <= '0;
    end
    rail_term <= (scan_core[CORE_W-1:LOCAL_W] == INDEX[CORE_W-1:LOCAL_W]) ? least : '0;
    self <= scan_core == INDEX;
    power_raise_before <= comes_first(!scan_raise, !own_raise, power_below);
    power_cut_before <= comes_first(scan_cut, own_cut, power_below);
    gradient_raise_before <= comes_first(!scan_raise, !own_raise, gradient_below);
    gradient_cut_before <= comes_first(scan_cut, own_cut, gradient_below);
  end

  // Select the power and gradient terms. The cut keys add the savings of the
  // cores after this one in the cut order, which are cut before it.
  power_t power_term;
  power_t gradient_term;
  power_t power_cut_term;
  power_t gradient_cut_term;

  always_comb begin
    power_term = (power_raise_before || self) ? term_cost : '0;
    gradient_term = (gradient_raise_before || self) ? term_cost : '0;
    power_cut_term = (power_cut_before || self) ? '0 : term_saving;
    gradient_cut_term = (gradient_cut_before || self) ? '0 : term_saving;
  end

  // Add the selected terms to their keys by segments, because the selects
  // leave too little of the cycle for an add that ripples through every bit
  localparam int unsigned KEY_SEGMENTS = 2;

  key_t power_key_next;
  key_t gradient_key_next;
  key_t power_cut_key_next;
  key_t gradient_cut_key_next;
  // verilator lint_off UNUSEDSIGNAL
  logic power_key_carry;
  logic gradient_key_carry;
  logic power_cut_key_carry;
  logic gradient_cut_key_carry;
  // verilator lint_on UNUSEDSIGNAL

  msk_select_add #(
      .WIDTH(KEY_W),
      .SEGMENTS(KEY_SEGMENTS)
  ) u_power_add (
      .left(power_key),
      .right(KEY_W'(power_term)),
      .carry_in(1'b0),
      .sum(power_key_next),
      .carry_out(power_key_carry)
  );

  msk_select_add #(
      .WIDTH(KEY_W),
      .SEGMENTS(KEY_SEGMENTS)
  ) u_gradient_add (
      .left(gradient_key),
      .right(KEY_W'(gradient_term)),
      .carry_in(1'b0),
      .sum(gradient_key_next),
      .carry_out(gradient_key_carry)
  );

  msk_select_add #(
      .WIDTH(KEY_W),
      .SEGMENTS(KEY_SEGMENTS)
  ) u_power_cut_add (
      .left(power_cut_key),
      .right(KEY_W'(power_cut_term)),
      .carry_in(1'b0),
      .sum(power_cut_key_next),
      .carry_out(power_cut_key_carry)
  );

  msk_select_add #(
      .WIDTH(KEY_W),
      .SEGMENTS(KEY_SEGMENTS)
  ) u_gradient_cut_add (
      .left(gradient_cut_key),
      .right(KEY_W'(gradient_cut_term)),
      .carry_in(1'b0),
      .sum(gradient_cut_key_next),
      .carry_out(gradient_cut_key_carry)
  );

  // Accumulate the keys and ranks. Every key term is 0 outside a scan, so
  // only the ranks wait for a valid term.
  always_ff @(posedge clk) begin
    if (clear) begin
      equal_key <= '0;
      priority_key <= '0;
      rail_key <= '0;
      power_key <= '0;
      gradient_key <= '0;
      power_cut_key <= '0;
      gradient_cut_key <= '0;
    end else begin
      equal_key <= equal_key + KEY_W'(lesser);
      priority_key <= priority_key + KEY_W'(priority_term);
      rail_key <= rail_key + RAIL_KEY_W'(rail_term);
      power_key <= power_key_next;
      gradient_key <= gradient_key_next;
      power_cut_key <= power_cut_key_next;
      gradient_cut_key <= gradient_cut_key_next;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      power_rank <= '0;
      power_cut_rank <= '0;
      gradient_rank <= '0;
      gradient_cut_rank <= '0;
    end else if (term_valid) begin
      power_rank <= power_rank + RANK_W'(power_raise_before);
      power_cut_rank <= power_cut_rank + RANK_W'(power_cut_before);
      gradient_rank <= gradient_rank + RANK_W'(gradient_raise_before);
      gradient_cut_rank <= gradient_cut_rank + RANK_W'(gradient_cut_before);
    end
  end

endmodule
