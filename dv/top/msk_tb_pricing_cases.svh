// Pricing of cores held below their software ceiling

// Cores capped by a thermal trip, four class-0 cores under the class pattern
localparam int unsigned CAPPED_CORES = 4;
localparam int unsigned CAPPED_LEVEL = 3;

// Grant of 2 W per core, held at the package output maximum, and thermal
// budgets held at 3.5 W per core as in the allocator's unit cases
localparam real CAPPED_GRANT_PER_CORE = 2.0;
localparam real CAPPED_THERMAL_BUDGET = 3.5;

// Class-0 core of a given index under the class pattern
function automatic int unsigned capped_core(int unsigned index);
  return 4 * index;
endfunction

// Read every core's budget and level and give the sum of the budgets
task automatic read_budget_sum(output real watts, output int unsigned at_cap);
  logic [31:0] budget;
  logic [31:0] level;
  watts  = 0.0;
  at_cap = 0;
  for (int c = 0; c < core_count; c++) begin
    u_apb.read(core_reg(c, CORE_BUDGET), budget);
    u_apb.read(core_reg(c, CORE_LEVEL), level);
    watts += real'(budget[23:0]) / 65536.0;
    if (level[15:12] <= CAPPED_LEVEL) at_cap++;
  end
endtask

// Four class-0 cores tripped to level 3 under a grant held at 2 W per core
task automatic test_capped_price();
  logic [31:0] data;
  int unsigned limit;
  int unsigned hottest;
  int unsigned at_cap;
  int unsigned core;
  logic [31:0] held;
  real grant_watts;
  real budget_watts;

  control_bring_up(1'b0);
  grant_watts = CAPPED_GRANT_PER_CORE * NUM_CORES;
  u_apb.write(REG_CAP_PKG_MAX, watts_code(grant_watts));
  u_apb.write(REG_CAP_CORE_MAX, watts_code(CAPPED_THERMAL_BUDGET));
  start_policy();
  resync_periods();
  observe_span(10, "grant held at its maximum");
  u_apb.read(REG_PKG_GRANT, data);
  $display("tb: cycle %0d grant 0x%08h (%.3f W), maximum %.3f W", cycle, data,
           real'(data[29:0]) / 65536.0, grant_watts);
  held = watts_code(grant_watts);
  if (data[29:0] != held) begin
    report_error($sformatf("capped_price: grant 0x%08h is not held at 0x%08h", data, held));
  end
  read_budget_sum(budget_watts, at_cap);
  $display("capped_price: uncapped, budgets %.3f W of a %.3f W grant", budget_watts, grant_watts);

  // Trip four class-0 cores to level 3 with a sensor that reads 40 C high
  hottest = 0;
  for (int c = 0; c < core_count; c++) begin
    if ((filter_state[c] >> TEMP_FILT_FRAC) > hottest) hottest = filter_state[c] >> TEMP_FILT_FRAC;
  end
  limit = hottest + 40;
  u_apb.write(REG_THERM_TRIP, 32'(CAPPED_LEVEL << 16) | limit);
  for (int i = 0; i < int'(CAPPED_CORES); i++) u_plant.sensor_offset_c[capped_core(i)] = 40.0;
  $display("tb: cycle %0d cores 0, 4, 8 and 12 heated past the trip limit code %0d", cycle, limit);
  resync_periods();
  observe_span(16, "four cores tripped");
  u_apb.read(REG_TRIP, data);
  for (int i = 0; i < int'(CAPPED_CORES); i++) begin
    core = capped_core(i);
    if (!data[core]) report_error($sformatf("capped_price: TRIP bit of core %0d not set", core));
    if (u_clkgen.level[core] > CAPPED_LEVEL) begin
      report_error($sformatf(
                   "capped_price: core %0d at level %0d while tripped", core, u_clkgen.level[core]
                   ));
    end
  end
  read_budget_sum(budget_watts, at_cap);
  $display(
      "capped_price: capped, budgets %.3f W of a %.3f W grant, %0d cores at or below level %0d",
      budget_watts, grant_watts, at_cap, CAPPED_LEVEL);

  // Cool the cores and lift the cap
  for (int i = 0; i < int'(CAPPED_CORES); i++) u_plant.sensor_offset_c[capped_core(i)] = 0.0;
  $display("tb: cycle %0d the four cores cooled", cycle);
  resync_periods();
  observe_span(12, "trip left");
  read_budget_sum(budget_watts, at_cap);
  $display("capped_price: cap lifted, budgets %.3f W of a %.3f W grant", budget_watts, grant_watts);
endtask

// Run a test of this file, telling whether the name is one of them
task automatic run_pricing_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "capped_price": test_capped_price();
    default: known = 1'b0;
  endcase
endtask
