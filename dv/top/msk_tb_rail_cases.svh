// Rail model tests

localparam real RAIL_CODE_VOLTS = 25.0e-6;
localparam real RM_TOLERANCE_CODES = 40.0;

// Step samples of the rail model since reset, one queue entry per step
longint unsigned vf_trace_base;
int unsigned vf_trace[NUM_RAILS][$];
bit vf_delay_fits[5];
bit rm_sample_enable[NUM_RAILS][$];
int unsigned rm_sample_horizon[NUM_RAILS][$];
int unsigned rm_sample_ceiling[NUM_RAILS][$];
longint unsigned rm_sample_cycle[NUM_RAILS][$];
longint unsigned rm_index;
bit rm_enable_seen;
int unsigned rm_horizon_seen;
int unsigned vforce_seen[NUM_RAILS];
int unsigned ceiling_seen[NUM_RAILS];
longint unsigned ceiling_change[NUM_RAILS][$];

// Committed rail currents read over the bus, with the cycle of each commit
longint unsigned rm_commit_cycle[$];
int unsigned rm_commit_current[$];

// Float model of every rail and its outputs per step
real fm_volts[NUM_RAILS];
real fm_amps[NUM_RAILS];
real fm_set_before[NUM_RAILS];
real fm_load_before[NUM_RAILS];
real fm_out_volts[NUM_RAILS][$];
real fm_out_droop[NUM_RAILS][$];
real fm_out_margin[NUM_RAILS][$];
bit fm_out_settled[NUM_RAILS][$];
int unsigned fm_quiet_steps[NUM_RAILS];

// Reads to compare
longint unsigned rm_read_cycle[$];
int unsigned rm_read_rail[$];
int unsigned rm_read_kind[$];
logic [31:0] rm_read_value[$];

// Tallies of the comparison
int unsigned rm_settled_compares;
int unsigned rm_moving_compares;
real rm_worst_settled;
real rm_worst_moving;
int unsigned rm_negative_droops;
int unsigned rm_positive_droops;
int unsigned rm_negative_margins;
int unsigned rm_positive_margins;

initial begin
  rm_index = 0;
  rm_enable_seen = 1'b0;
  rm_horizon_seen = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    vforce_seen[r]  = 0;
    ceiling_seen[r] = 0;
  end
  clear_rail_model();
end

// Start the samples and the float model from reset
function automatic void clear_rail_model();
  for (int r = 0; r < NUM_RAILS; r++) begin
    vf_trace[r].delete();
    rm_sample_enable[r].delete();
    rm_sample_horizon[r].delete();
    rm_sample_ceiling[r].delete();
    rm_sample_cycle[r].delete();
    ceiling_change[r].delete();
    fm_out_volts[r].delete();
    fm_out_droop[r].delete();
    fm_out_margin[r].delete();
    fm_out_settled[r].delete();
    fm_volts[r] = 0.0;
    fm_amps[r] = 0.0;
    fm_set_before[r] = 0.0;
    fm_load_before[r] = 0.0;
    fm_quiet_steps[r] = 0;
  end
  rm_commit_cycle.delete();
  rm_commit_current.delete();
  foreach (vf_delay_fits[d]) vf_delay_fits[d] = 1'b1;
  rm_read_cycle.delete();
  rm_read_rail.delete();
  rm_read_kind.delete();
  rm_read_value.delete();
  rm_settled_compares = 0;
  rm_moving_compares = 0;
  rm_worst_settled = 0.0;
  rm_worst_moving = 0.0;
  rm_negative_droops = 0;
  rm_positive_droops = 0;
  rm_negative_margins = 0;
  rm_positive_margins = 0;
endfunction

// Hold the voltage in force and each rail's highest ceiling for the next edge
always @(negedge clk) begin
  int unsigned highest;
  int requested;
  if (vf_trace[0].size() == 0) vf_trace_base = cycle;
  for (int r = 0; r < NUM_RAILS; r++) begin
    vforce_seen[r] = vf_value[r];
    vf_trace[r].push_back(vf_value[r]);
    highest = 0;
    for (int c = 8 * r; c < 8 * r + 8 && c < NUM_CORES; c++) begin
      if (u_droop.level[c] > highest) highest = u_droop.level[c];
      if (clkgen_req[c]) begin
        requested = clk_code_level(clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]);
        if (requested > int'(highest)) highest = requested;
      end
    end
    if (highest != ceiling_seen[r]) ceiling_change[r].push_back(cycle);
    ceiling_seen[r] = highest;
  end
end

// Tell whether a rail's highest ceiling changed within two cycles of a sample
function automatic bit ceiling_moving(int unsigned rail, longint unsigned when);
  foreach (ceiling_change[rail][i]) begin
    if (ceiling_change[rail][i] + 4 >= when && ceiling_change[rail][i] <= when + 4) return 1'b1;
  end
  return 1'b0;
endfunction

// Take one rail's step sample in each cycle, as the frame counter selects it
always @(posedge clk) begin
  int unsigned rail;
  if (!rst_n) begin
    rm_index = 0;
    rm_enable_seen = 1'b0;
    rm_horizon_seen = 0;
    clear_rail_model();
  end else begin
    rail = rm_index % 8;
    if (rail < NUM_RAILS) begin
      rm_sample_enable[rail].push_back(rm_enable_seen);
      rm_sample_horizon[rail].push_back(rm_horizon_seen);
      rm_sample_ceiling[rail].push_back(ceiling_seen[rail]);
      rm_sample_cycle[rail].push_back(cycle);
    end
    rm_index++;
    if (psel && penable && pready && pwrite && !pslverr && pstrb[0]) begin
      if (paddr == REG_RM_CTRL) rm_enable_seen = pwdata[0];
      if (paddr == REG_RM_HORIZON) rm_horizon_seen = pwdata[7:0];
    end
  end
end

// Voltage in force of the testbench copy in a cycle
function automatic int unsigned traced_vforce(int unsigned rail, longint unsigned when);
  if (vf_trace[rail].size() == 0 || when < vf_trace_base) return 0;
  if (when - vf_trace_base >= vf_trace[rail].size()) return vf_trace[rail][$];
  return vf_trace[rail][when-vf_trace_base];
endfunction

// Cycles by which the testbench copy leads opstate.vforce, from the RAIL_VFORCE reads
function automatic int vforce_delay();
  foreach (vf_delay_fits[d]) if (vf_delay_fits[d]) return d;
  return -1;
endfunction

// Committed current of a rail in a cycle, 2^-16 A
function automatic int unsigned committed_current(int unsigned rail, longint unsigned when);
  int unsigned value;
  value = 0;
  foreach (rm_commit_cycle[i]) begin
    if (rm_commit_cycle[i] <= when) value = rm_commit_current[i*NUM_RAILS+rail];
  end
  return value;
endfunction

// Run the float model of a rail over every sample up to a cycle
function automatic void advance_rail_model(int unsigned rail, longint unsigned upto);
  int unsigned k;
  real set_volts;
  real load_amps;
  real slope_in;
  real next_volts;
  real next_amps;
  real extended;
  real slope;
  bit quiet;
  int delay;
  k = fm_out_volts[rail].size();
  while (k < rm_sample_cycle[rail].size() && rm_sample_cycle[rail][k] <= upto) begin
    delay = (vforce_delay() < 0) ? 0 : vforce_delay();
    set_volts = real'(traced_vforce(rail, rm_sample_cycle[rail][k] - delay)) * RAIL_CODE_VOLTS;
    load_amps = real'(committed_current(rail, rm_sample_cycle[rail][k])) / 65536.0;
    if (rm_sample_enable[rail][k]) begin
      slope_in = set_volts - fm_set_before[rail];
      next_volts = rail_step_terms[0] * fm_volts[rail] + rail_step_terms[1] * fm_amps[rail] +
          rail_step_terms[4] * fm_load_before[rail] + rail_step_terms[6] * fm_set_before[rail] +
          rail_step_terms[8] * slope_in;
      next_amps = rail_step_terms[2] * fm_volts[rail] + rail_step_terms[3] * fm_amps[rail] +
          rail_step_terms[5] * fm_load_before[rail] + rail_step_terms[7] * fm_set_before[rail] +
          rail_step_terms[9] * slope_in;
    end else begin
      next_volts = set_volts;
      next_amps  = 0.0;
    end
    slope = next_volts - fm_volts[rail];
    extended = next_volts + real'(rm_sample_horizon[rail][k]) * slope;

    // A step is settled once the voltage and set point have held for 16 steps
    quiet = (slope < 2.0e-6 && slope > -2.0e-6 && set_volts == fm_set_before[rail]);
    fm_quiet_steps[rail] = quiet ? fm_quiet_steps[rail] + 1 : 0;

    fm_out_volts[rail].push_back(next_volts);
    fm_out_droop[rail].push_back((set_volts - extended) / RAIL_CODE_VOLTS);
    fm_out_margin[rail].push_back(extended / RAIL_CODE_VOLTS - real'(VRAIL_PER_VCODE * level_vmin(
                                  rm_sample_ceiling[rail][k])));
    fm_out_settled[rail].push_back(fm_quiet_steps[rail] >= 16);
    fm_volts[rail] = next_volts;
    fm_amps[rail] = next_amps;
    fm_set_before[rail] = set_volts;
    fm_load_before[rail] = load_amps;
    k++;
  end
endfunction

// Signed 17-bit field of a read
function automatic int signed vdiff_value(logic [31:0] data);
  return int'(signed'(data[16:0]));
endfunction

// Compare every read taken so far with the float model
function automatic void compare_rail_reads();
  int step;
  real expected;
  real seen;
  real difference;
  bit at_rest;
  string names[3];
  names = '{"RAIL_VMODEL", "RAIL_VDROOP", "RAIL_MARGIN"};

  // Align the copy of the voltage in force with the block's own value
  foreach (rm_read_cycle[i]) begin
    if (rm_read_kind[i] != 3) continue;
    foreach (vf_delay_fits[d]) begin
      if (traced_vforce(rm_read_rail[i], rm_read_cycle[i] - d) != rm_read_value[i][15:0]) begin
        vf_delay_fits[d] = 1'b0;
      end
    end
    if (vforce_delay() < 0) begin
      report_error($sformatf(
                   "RAIL_VFORCE[%0d] in cycle %0d reads %0d, which the voltage in force copy never held",
                   rm_read_rail[i],
                   rm_read_cycle[i],
                   rm_read_value[i][15:0]
                   ));
      foreach (vf_delay_fits[d]) vf_delay_fits[d] = 1'b1;
    end
  end
  for (int r = 0; r < NUM_RAILS; r++) advance_rail_model(r, cycle);
  foreach (rm_read_cycle[i]) begin
    int unsigned rail;
    rail = rm_read_rail[i];

    // Find the latest step whose outputs are in place in the read cycle
    step = -1;
    for (int k = fm_out_volts[rail].size() - 1; k >= 0; k--) begin
      if (rm_sample_cycle[rail][k] + RM_OUTPUT_DELAY <= rm_read_cycle[i]) begin
        step = k;
        break;
      end
    end
    if (step < 0 || rm_read_kind[i] == 3) continue;
    case (rm_read_kind[i])
      0: begin
        expected = fm_out_volts[rail][step] / RAIL_CODE_VOLTS;
        seen = real'(rm_read_value[i][15:0]);
      end
      1: begin
        expected = fm_out_droop[rail][step];
        seen = real'(vdiff_value(rm_read_value[i]));
        if (vdiff_value(rm_read_value[i]) < 0) rm_negative_droops++;
        else if (vdiff_value(rm_read_value[i]) > 0) rm_positive_droops++;
      end
      default: begin
        if (ceiling_moving(rail, rm_sample_cycle[rail][step])) continue;
        expected = fm_out_margin[rail][step];
        seen = real'(vdiff_value(rm_read_value[i]));
        if (vdiff_value(rm_read_value[i]) < 0) rm_negative_margins++;
        else if (vdiff_value(rm_read_value[i]) > 0) rm_positive_margins++;
      end
    endcase
    difference = seen - expected;
    if (difference < 0.0) difference = -difference;
    at_rest = fm_out_settled[rail][step];
    if (at_rest) begin
      rm_settled_compares++;
      if (difference > rm_worst_settled) rm_worst_settled = difference;
    end else begin
      rm_moving_compares++;
      if (difference > rm_worst_moving) rm_worst_moving = difference;
    end
    if (difference > RM_TOLERANCE_CODES + 1.0) begin
      report_error($sformatf(
                   "%s[%0d] in cycle %0d reads %0.0f, the model gives %.1f (%.3f mV apart, settled %0b)",
                   names[rm_read_kind[i]],
                   rail,
                   rm_read_cycle[i],
                   seen,
                   expected,
                   difference * 0.025,
                   at_rest
                   ));
    end
  end
  rm_read_cycle.delete();
  rm_read_rail.delete();
  rm_read_kind.delete();
  rm_read_value.delete();
endfunction

// Read the committed rail currents of the window that closed last
task automatic read_committed_currents();
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  addrs = new[NUM_RAILS];
  for (int r = 0; r < NUM_RAILS; r++) addrs[r] = rail_reg(r, RAIL_CURRENT);
  u_apb.read_burst(addrs, data, sampled);
  if (rm_commit_cycle.size() != 0 && rm_commit_cycle[$] + WINDOW_CYCLES != last_close_cycle + COMMIT_DELAY) begin
    report_error($sformatf(
                 "committed currents of the window before cycle %0d were not read",
                 last_close_cycle + COMMIT_DELAY
                 ));
  end
  rm_commit_cycle.push_back(last_close_cycle + COMMIT_DELAY);
  for (int r = 0; r < NUM_RAILS; r++) rm_commit_current.push_back(data[r][26:0]);
endtask

// Read a rail's outputs back to back and keep them for the comparison
task automatic read_rail_outputs(int unsigned rail, bit all_words);
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  addrs = new[all_words ? 4 : 1];
  addrs[0] = rail_reg(rail, RAIL_VMODEL);
  if (all_words) begin
    addrs[1] = rail_reg(rail, RAIL_VDROOP);
    addrs[2] = rail_reg(rail, RAIL_MARGIN);
    addrs[3] = rail_reg(rail, RAIL_VFORCE);
  end
  u_apb.read_burst(addrs, data, sampled);
  foreach (addrs[i]) begin
    rm_read_cycle.push_back(sampled[i]);
    rm_read_rail.push_back(rail);
    rm_read_kind.push_back(i);
    rm_read_value.push_back(data[i]);
  end
endtask

// Write every rail's coefficients into the shadow set and read the last rail back
task automatic write_rail_coefficients();
  for (int r = 0; r < NUM_RAILS; r++) begin
    for (int t = 0; t < int'(RM_TERMS); t++) begin
      u_apb.write(REG_RM_COEF + 16'(RM_STRIDE * r + 4 * t), rail_coef_regs[t]);
    end
  end
  for (int t = 0; t < int'(RM_TERMS); t++) begin
    u_apb.read_check(REG_RM_COEF + 16'(RM_STRIDE * (NUM_RAILS - 1) + 4 * t), rail_coef_regs[t], '1,
                     $sformatf("RM term %0d of the last rail", t));
  end
endtask

// Copy the shadow coefficients into the active set
task automatic apply_rail_coefficients();
  u_apb.write(REG_RM_CTRL, 32'h2);
  wait_cycles(12);
  u_apb.read_check(REG_RM_CTRL, 32'h0, '1, "RM_CTRL after the copy");
  $display("tb: cycle %0d rail model coefficients applied", cycle);
endtask

// Rail model against the float model of the same circuit, with its droop and margin
task automatic test_rail_model();
  longint unsigned deadline;
  real plant_mv;
  real model_mv;
  int unsigned windows;

  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(4);
  if (!rail_file_loaded) report_error("rail circuit not loaded");

  // Coefficients of the testbench circuit into the shadow set
  u_apb.read_check(REG_RM_CTRL, 32'h0, '1, "RM_CTRL reset value");
  u_apb.read_check(REG_RM_COEF, 32'h0, '1, "RM_A11[0] reset value");
  write_rail_coefficients();

  // Disabled, the model follows the voltage in force
  wait_window_phase(COMMIT_DELAY + 4);
  read_committed_currents();
  for (int r = 0; r < NUM_RAILS; r++) read_rail_outputs(r, r == 0);
  compare_rail_reads();

  // Apply, then enable with no horizon
  apply_rail_coefficients();
  u_apb.write(REG_RM_HORIZON, 32'h0);
  u_apb.write(REG_RM_CTRL, 32'h1);
  $display("tb: cycle %0d rail model enabled", cycle);

  // One window at a time: commit, stimulus, then dense reads until the next commit
  windows = 26;
  for (int w = 0; w < int'(windows); w++) begin
    wait_window_phase(COMMIT_DELAY + 4);
    read_committed_currents();
    case (w)
      3: begin
        $display("tb: cycle %0d rail 0 cores go quiet", cycle);
        for (int c = 0; c < 8; c++) u_cores.set_load(c, 16, 16, 0);
      end
      7: begin
        $display("tb: cycle %0d rail 0 cores busy again", cycle);
        for (int c = 0; c < 8; c++) u_cores.set_load(c, 200, 200, 0);
      end
      11: begin
        $display("tb: cycle %0d horizon 4 steps", cycle);
        u_apb.write(REG_RM_HORIZON, 32'h4);
      end
      13: begin
        $display("tb: cycle %0d rail 0 ceilings to level 10", cycle);
        for (int c = 0; c < 8; c++) set_core_limits(c, 0, 10);
      end
      19: begin
        $display("tb: cycle %0d rail 0 ceilings back to level 15", cycle);
        for (int c = 0; c < 8; c++) set_core_limits(c, 0, 15);
      end
      default: ;
    endcase
    deadline = last_close_cycle + WINDOW_CYCLES + COMMIT_DELAY - 24;
    while (cycle < deadline) begin
      read_rail_outputs(0, 1'b1);
      read_rail_outputs(1 + (cycle % (NUM_RAILS - 1)), 1'b0);
    end
    compare_rail_reads();
    plant_mv = u_rail.node_volts[0] * 1000.0;
    model_mv = fm_out_volts[0][fm_out_volts[0].size()-1] * 1000.0;
    $display("tb: window %0d rail 0 plant %.2f mV, model %.2f mV, set %.2f mV, committed %.2f A",
             w, plant_mv, model_mv, real'(vforce_seen[0]) * 0.025, real'(committed_current(0, cycle
             )) / 65536.0);
  end

  // Report and check the comparison and the signs
  $display("rail model: RAIL_VFORCE reads match the voltage in force copy of %0d cycles before",
           vforce_delay());
  $display("rail model: %0d settled reads within %.3f mV, %0d moving reads within %.3f mV",
           rm_settled_compares, rm_worst_settled * 0.025, rm_moving_compares,
           rm_worst_moving * 0.025);
  $display("rail model: droop read %0d times above and %0d times below zero, margin %0d and %0d",
           rm_positive_droops, rm_negative_droops, rm_positive_margins, rm_negative_margins);
  if (rm_settled_compares < 50) report_error("fewer than 50 settled rail model reads");
  if (rm_moving_compares < 50) report_error("fewer than 50 rail model reads in a transient");
  if (rm_positive_droops == 0) report_error("no positive droop read under load");
  if (rm_negative_droops == 0) report_error("no negative droop read after the load fell");

  // A coefficient that saturates the state sets the overflow bit
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_RM_OVERFLOW));
  u_apb.write(REG_RM_COEF, 32'h7FFF_FFFF);
  u_apb.write(REG_RM_CTRL, 32'h3);
  $display("tb: cycle %0d rail 0 A11 at its largest value", cycle);
  wait_cycles(400);
  u_apb.read_check(REG_RM_OVERFLOW, 32'h1, '1, "RM_OVERFLOW with a saturating rail 0");
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_RM_OVERFLOW), 32'(1 << IRQ_RM_OVERFLOW),
                   "IRQ_STATUS.RM_OVERFLOW");
  if (!irq) report_error("irq low with RM_OVERFLOW set and enabled");
  u_apb.write(REG_RM_CTRL, 32'h0);
  wait_cycles(20);
  u_apb.write(REG_RM_OVERFLOW, 32'hFF);
  u_apb.read_check(REG_RM_OVERFLOW, 32'h0, '1, "RM_OVERFLOW after the clear with the model off");
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, 32'(1 << IRQ_RM_OVERFLOW),
                   "IRQ_STATUS.RM_OVERFLOW after the clear");
  u_apb.write(REG_RM_COEF, rail_coef_regs[0]);
endtask
