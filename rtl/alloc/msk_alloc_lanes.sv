// Allocator price lanes

module msk_alloc_lanes
  import msk_pkg::*;
  import msk_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned GROUP_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1,
    localparam int unsigned VOFF_W = LEAK_VFRAC_W + 3
) (
    input logic clk,
    input logic rst_n,
    input logic pass_issue,
    input pass_e pass_kind,
    input logic [GROUP_W-1:0] pass_group,
    input logic search_start,
    input logic volt_plan,

    input activity_t act_unit[NUM_CORES],
    input temp_t temp_l[NUM_CORES],
    input freq_t [NUM_LEVELS-1:0] freq_l,
    input leak_t [LEAK_ENTRIES-1:0] leak_l,
    input scale_t [NUM_LEVELS-1:0] vscale_l,
    input logic [VOFF_W-1:0] voffset_l[NUM_LEVELS],
    input logic [NUM_CORES-1:0] wake_l,
    input level_t floor_l[NUM_CORES],
    input level_t ceil_l[NUM_CORES],
    input level_t kfloor[NUM_RAILS],
    input level_t demand_ceil[NUM_CORES],
    input level_t demand_ceil_volt[NUM_CORES],
    input level_t demand_hold[NUM_CORES],
    input level_t demand_hold_volt[NUM_CORES],
    input level_t demand_up[NUM_CORES],
    input level_t demand_up_volt[NUM_CORES],
    input level_t demand_down[NUM_CORES],
    input level_t demand_down_volt[NUM_CORES],
    input level_t lvl_window[NUM_CORES],
    input freq_t freq_window[NUM_CORES],
    input level_t lvl_commit[NUM_CORES],
    input level_t kwindow[NUM_RAILS],
    input level_t kcommit[NUM_RAILS],
    input scale_t scale_window[NUM_RAILS],
    input logic [VOFF_W-1:0] voffset_window[NUM_RAILS],
    input power_t core_budget[NUM_CORES],

    output level_t lo[NUM_CORES],
    output level_t krail[NUM_RAILS],
    output power_t floor_price[NUM_CORES],
    output power_t price[NUM_CORES],
    output power_t price_up[NUM_CORES],
    output power_t price_volt[NUM_CORES],
    output power_t price_low[NUM_CORES],
    output power_t price_low_volt[NUM_CORES],
    output power_t pred_window[NUM_CORES],
    output power_t pred_commit[NUM_CORES],
    output power_t demand_price[NUM_CORES],
    output power_t demand_floor[NUM_CORES],
    output power_t hold_price[NUM_CORES],
    output power_t raise_price[NUM_CORES],
    output power_t cut_price[NUM_CORES]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned PRICERS = 3;
  localparam int unsigned TAG_W = 4 + GROUP_W;

  // Candidate level of a search step, clipped to the table
  function automatic logic [LEVEL_W:0] candidate(level_t base, pass_e kind, int unsigned idx);
    automatic int unsigned stride;
    stride = (kind == PASS_OWN_COARSE || kind == PASS_RAIL_COARSE) ? 4 : 1;
    return (LEVEL_W + 1)'(base) + (LEVEL_W + 1)'(stride * (idx + 1));
  endfunction

  function automatic level_t clip_level(logic [LEVEL_W:0] value);
    return value[LEVEL_W] ? level_t'(TOP_LEVEL) : value[LEVEL_W-1:0];
  endfunction

  function automatic level_t max_level(level_t x, level_t y);
    return (x > y) ? x : y;
  endfunction

  function automatic level_t min_level(level_t x, level_t y);
    return (x < y) ? x : y;
  endfunction

  logic price_valid[PER_RAIL][PRICERS];
  logic [TAG_W-1:0] price_tag[PER_RAIL][PRICERS];
  power_t price_out[PER_RAIL][PRICERS];

  for (genvar j = 0; j < PER_RAIL; j++) begin : g_lane
    for (genvar k = 0; k < PRICERS; k++) begin : g_pricer
      level_t in_level;
      level_t in_vlevel;
      freq_t in_freq;
      logic in_use_freq;
      logic [CORE_W-1:0] core;
      logic [GROUP_W-1:0] rail;

      always_comb begin
        core = CORE_W'(int'(pass_group) * PER_RAIL + j);
        rail = pass_group;
        in_level = '0;
        in_vlevel = '0;
        in_freq = '0;
        in_use_freq = 1'b0;
        unique case (pass_kind)
          PASS_FLOOR: begin
            in_level  = floor_l[core];
            in_vlevel = kfloor[rail];
          end
          PASS_OWN_COARSE, PASS_OWN_FINE: begin
            in_level  = clip_level(candidate(lo[core], pass_kind, k));
            in_vlevel = max_level(in_level, kfloor[rail]);
          end
          PASS_RAIL_COARSE, PASS_RAIL_FINE: begin
            in_level  = clip_level(candidate(lo[core], pass_kind, k));
            in_vlevel = krail[rail];
          end
          // Price the level, the level above and the next rail voltage
          PASS_FINAL: begin
            in_level  = (k == 1) ? clip_level((LEVEL_W + 1)'(lo[core]) + 1'b1) : lo[core];
            in_vlevel = krail[rail];
            if (k == 1) in_vlevel = max_level(in_level, krail[rail]);
            if (k == 2) in_vlevel = clip_level((LEVEL_W + 1)'(krail[rail]) + 1'b1);
          end
          // Price the level below at the rail voltage and the next one
          PASS_TRIM: begin
            in_level  = (lo[core] == '0) ? '0 : lo[core] - 1'b1;
            in_vlevel = krail[rail];
            if (k != 0) in_vlevel = clip_level((LEVEL_W + 1)'(krail[rail]) + 1'b1);
          end
          // Price the ceiling, the floor and the present level
          PASS_DEMAND_FIRST: begin
            in_level = (k == 0) ? demand_ceil[core] : (k == 1) ? floor_l[core] : demand_hold[core];
            in_vlevel = (k == 0) ? demand_ceil_volt[core] : (k == 1) ? kfloor[rail] :
                demand_hold_volt[core];
          end
          // Price one level up and one level down
          PASS_DEMAND_SECOND: begin
            in_level  = (k == 0) ? demand_up[core] : demand_down[core];
            in_vlevel = (k == 0) ? demand_up_volt[core] : demand_down_volt[core];
          end
          // Price the window at its average frequency and the committed level
          PASS_PRED: begin
            in_level = (k == 0) ? lvl_window[core] : lvl_commit[core];
            in_vlevel = (k == 0) ? kwindow[rail] : kcommit[rail];
            in_freq = freq_window[core];
            in_use_freq = (k == 0);
          end
          default: ;
        endcase
      end

      msk_alloc_pricer #(
          .TAG_W(TAG_W)
      ) u_pricer (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(pass_issue),
          .in_tag({pass_kind, pass_group}),
          .in_activity(act_unit[core]),
          .in_temp(temp_l[core]),
          .in_level(in_level),
          .in_vlevel(in_vlevel),
          .in_freq(in_freq),
          .in_use_freq(in_use_freq),
          .in_scale(scale_window[rail]),
          .in_voffset(voffset_window[rail]),
          .level_freq(freq_l),
          .vscale(vscale_l),
          .voffset(voffset_l),
          .leak_grid(leak_l),
          .out_valid(price_valid[j][k]),
          .out_tag(price_tag[j][k]),
          .out_price(price_out[j][k])
      );
    end
  end

  // Write the prices back
  pass_e back_kind;
  logic [GROUP_W-1:0] back_group;
  assign back_kind  = pass_e'(price_tag[0][0][TAG_W-1:GROUP_W]);
  assign back_group = price_tag[0][0][GROUP_W-1:0];

  always_ff @(posedge clk) begin
    if (price_valid[0][0]) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        automatic logic [CORE_W-1:0] c = CORE_W'(int'(back_group) * PER_RAIL + j);
        unique case (back_kind)
          PASS_FLOOR: floor_price[c] <= price_out[j][0];
          PASS_FINAL: begin
            price[c] <= price_out[j][0];
            price_up[c] <= price_out[j][1];
            price_volt[c] <= price_out[j][2];
          end
          PASS_TRIM: begin
            price_low[c] <= price_out[j][0];
            price_low_volt[c] <= price_out[j][1];
          end
          PASS_PRED: begin
            pred_window[c] <= price_out[j][0];
            pred_commit[c] <= price_out[j][1];
          end
          PASS_DEMAND_FIRST: begin
            demand_price[c] <= price_out[j][0];
            demand_floor[c] <= price_out[j][1];
            hold_price[c]   <= price_out[j][2];
          end
          PASS_DEMAND_SECOND: begin
            raise_price[c] <= price_out[j][0];
            cut_price[c]   <= price_out[j][1];
          end
          default: ;
        endcase
      end
    end
  end

  // Step each core's level search
  always_ff @(posedge clk) begin
    if (search_start) begin
      for (int c = 0; c < NUM_CORES; c++) lo[c] <= floor_l[c];
    end else if (price_valid[0][0]) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        automatic logic [CORE_W-1:0] c = CORE_W'(int'(back_group) * PER_RAIL + j);
        automatic logic [GROUP_W-1:0] r = back_group;
        automatic level_t hi = ceil_l[c];
        automatic level_t next = lo[c];
        if (back_kind == PASS_RAIL_COARSE || back_kind == PASS_RAIL_FINE) begin
          hi = min_level(ceil_l[c], krail[r]);
        end
        for (int k = 0; k < PRICERS; k++) begin
          automatic logic [LEVEL_W:0] cand = candidate(lo[c], back_kind, k);
          if (cand <= (LEVEL_W + 1)'(hi) && price_out[j][k] <= core_budget[c]) begin
            next = cand[LEVEL_W-1:0];
          end
        end
        if (back_kind inside {PASS_OWN_COARSE, PASS_OWN_FINE, PASS_RAIL_COARSE, PASS_RAIL_FINE}) begin
          lo[c] <= next;
        end
      end
    end
  end

  // Plan each rail's voltage from its floor and the own levels of its cores
  // that set it. A core priced at wake activity can afford a high level at
  // its own voltage, so it sets the rail only where every core of the rail
  // is priced that way.
  always_ff @(posedge clk) begin
    if (volt_plan) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        automatic logic   all_wake = &wake_l[r*PER_RAIL+:PER_RAIL];
        automatic reach_t reach = reach_of(kfloor[r]);
        for (int j = 0; j < PER_RAIL; j++) begin
          if (all_wake || !wake_l[r*PER_RAIL+j]) reach = reach | reach_of(lo[r*PER_RAIL+j]);
        end
        krail[r] <= top_of(reach);
      end
    end
  end

endmodule
