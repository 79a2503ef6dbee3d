// Window inputs, plant trace and estimate log

// Capping result after the period start, and allocation limit after it
localparam int unsigned CAP_RESULT_DELAY = 1 + NUM_RAILS + NUM_CORES + 10;
localparam int unsigned ALLOC_LIMIT = 200;

// Values the tests program
int unsigned init_level;
int unsigned slew_step;
real pkg_cap_watts;

initial begin
  init_level = 4;
  slew_step = VREG_SLEW_Q8;
  pkg_cap_watts = 0.0;
end

// Estimation tables: tag 0 from characterization, 1 the swap bank, 2 the reset values
localparam int unsigned BANK_CHAR = 0;
localparam int unsigned BANK_SWAP = 1;
localparam int unsigned BANK_RESET = 2;

int unsigned bank_coef[3][NUM_EVENTS] = '{default: 0};
int unsigned bank_freq[3][NUM_LEVELS] = '{default: 0};
int unsigned bank_leak[3][LEAK_ENTRIES] = '{default: 0};
int unsigned bank_ret[3] = '{default: 0};

// Window accumulators
int unsigned window_counts[NUM_CORES][NUM_EVENTS];
longint unsigned window_vsum[NUM_RAILS];
longint unsigned window_v2sum[NUM_RAILS];
int unsigned window_vfirst[NUM_RAILS];
bit window_steady[NUM_RAILS];
int unsigned window_powered[NUM_CORES];

// Window sums of the frequency in force of the level the sequencer reports,
// taken only in cycles in which the core is powered and its clock runs
longint unsigned window_fsum[NUM_CORES];

// The same sums with clock-gated cycles counted at the level in force
longint unsigned window_wsum[NUM_CORES];
int logged_window = -1;

// Window sums of the sequencer's own voltage in force (RAIL_VFORCE)
longint unsigned force_vsum[NUM_RAILS];
longint unsigned force_v2sum[NUM_RAILS];

// Filtered temperature as the thermal manager keeps it
int unsigned filter_state[NUM_CORES];
bit filter_seen[NUM_CORES];
int unsigned cfg_filt_shift;

// Voltage in force as the sequencer models it, rebuilt from the regulator ports
int unsigned vf_setpoint[NUM_RAILS];
int unsigned vf_code[NUM_RAILS];
int unsigned vf_floor[NUM_RAILS];
int unsigned vf_high[NUM_RAILS];
bit vf_known[NUM_RAILS];
int unsigned vf_settle_left[NUM_RAILS];
bit vf_ramping[NUM_RAILS];
bit vf_up[NUM_RAILS];
bit vf_acked[NUM_RAILS];
bit vf_prev_req[NUM_RAILS];
longint unsigned vf_distance[NUM_RAILS];
int unsigned vf_value[NUM_RAILS];
int unsigned op_vmin_written[NUM_LEVELS];
longint unsigned vf_unsure_until;
longint unsigned vf_settled_from[NUM_RAILS];

// Cycles after the end of this copy's slew in which a window is not steady,
// because the sequencer's own slew may end a few cycles later
localparam int unsigned VF_SLEW_SLACK = 8;

// Table banks: tag of the active bank, and a requested swap
int unsigned active_bank_tag;
bit active_bank_index;
int unsigned shadow_bank_tag;
bit swap_pending;
longint unsigned last_close_cycle;

// Loop state seen on the bus
bit loop_running;
longint unsigned period_start;
longint unsigned commit_cycle[$];

// Plant power, one entry per cycle
real power_trace[$];
int log_fd;
bit logging;
bit reset_logged;
bit log_filter;

initial begin
  cfg_filt_shift  = 0;
  vf_unsure_until = 0;
  for (int l = 0; l < NUM_LEVELS; l++) op_vmin_written[l] = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    vf_setpoint[r] = 0;
    vf_code[r] = 0;
    vf_value[r] = 0;
    vf_prev_req[r] = 1'b0;
    vf_settled_from[r] = 0;
  end
  active_bank_tag = 2;
  shadow_bank_tag = 2;
  active_bank_index = 1'b0;
  swap_pending = 1'b0;
  last_close_cycle = 0;
  log_fd = 0;
  logging = 1'b0;
  log_filter = 1'b0;
  reset_logged = 1'b1;
  loop_running = 1'b0;
  period_start = 0;
  for (int c = 0; c < core_count; c++) begin
    filter_state[c] = 0;
    filter_seen[c]  = 1'b0;
  end
  clear_window();
end

// Start every window sum from zero
function automatic void clear_window();
  for (int c = 0; c < core_count; c++) begin
    window_powered[c] = 0;
    window_fsum[c] = 0;
    window_wsum[c] = 0;
    for (int e = 0; e < event_count; e++) window_counts[c][e] = 0;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    window_vsum[r]   = 0;
    window_v2sum[r]  = 0;
    window_steady[r] = 1'b1;
    window_vfirst[r] = vf_value[r];
    force_vsum[r]    = 0;
    force_v2sum[r]   = 0;
  end
endfunction

// Track the window on the values the block samples at this edge
always @(posedge clk) begin
  int unsigned temps[NUM_CORES];
  int unsigned swap_tag;
  step_vforce();
  if (!rst_n) begin
    if (logging && !reset_logged) $fdisplay(log_fd, "reset %0d", cycle);
    reset_logged = 1'b1;
    since_reset = 0;
    window_index = 0;
    swap_pending = 1'b0;
    active_bank_tag = 2;
    shadow_bank_tag = 2;
    active_bank_index = 1'b0;
    for (int c = 0; c < core_count; c++) begin
      filter_state[c] = 0;
      filter_seen[c]  = 1'b0;
    end

    // Forget the op-point table, which a reset of the block clears
    for (int l = 0; l < NUM_LEVELS; l++) op_vmin_written[l] = 0;
    clear_window();
  end else begin
    reset_logged = 1'b0;
    if (since_reset % WINDOW_CYCLES == 0) clear_window();

    // Add this cycle's samples and voltages
    for (int c = 0; c < core_count; c++) begin
      if (core_powered[c]) begin
        window_powered[c]++;
        if (core_clk_en[c]) window_fsum[c] += bank_freq[active_bank_tag][u_dut.opstate.level[c]];
        window_wsum[c] += bank_freq[active_bank_tag][u_dut.opstate.level[c]];
      end
      for (int e = 0; e < event_count; e++) begin
        window_counts[c][e] += core_activity[(c*NUM_EVENTS+e)*ACT_W+:ACT_W];
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      window_vsum[r] += vf_value[r];
      window_v2sum[r] += longint'(vf_value[r]) * vf_value[r];
      if (vf_value[r] != window_vfirst[r] || vf_ramping[r] || cycle <= vf_unsure_until ||
          cycle < vf_settled_from[r]) begin
        window_steady[r] = 1'b0;
      end
      force_vsum[r] += u_dut.opstate.vforce[r];
      force_v2sum[r] += longint'(u_dut.opstate.vforce[r]) * u_dut.opstate.vforce[r];
    end

    // Close the window with the temperatures of the closing cycle
    if (since_reset % WINDOW_CYCLES == WINDOW_CYCLES - 1) begin
      for (int c = 0; c < core_count; c++) temps[c] = filter_state[c] >> TEMP_FILT_FRAC;
      if (swap_pending || swap_write_now()) begin
        active_bank_index = !active_bank_index;
        swap_tag = active_bank_tag;
        active_bank_tag = shadow_bank_tag;
        shadow_bank_tag = swap_tag;
        swap_pending = 1'b0;
      end
      last_close_cycle = cycle;
      if (logging) log_window(temps);
      window_index++;
    end else if (swap_write_now()) begin
      // Hold a swap request that completes at this edge for the next close
      swap_pending = 1'b1;
    end

    // Log the filtered temperatures at each period start and capping result
    if (logging && loop_running && cycle >= period_start &&
        ((cycle - period_start) % PERIOD_CYCLES == 0 ||
         (cycle - period_start) % PERIOD_CYCLES == CAP_RESULT_DELAY)) begin
      log_temps();
    end

    // Filter the samples of this cycle, and log the value the block sees from the next
    for (int c = 0; c < core_count; c++) begin
      if (temp_valid[c]) begin
        filter_sample(c, temp_code[c*TEMP_W+:TEMP_W]);
        if (logging && log_filter) begin
          $fdisplay(log_fd, "tfilt %0d %0d %0d", cycle + 1, c, filter_state[c] >> TEMP_FILT_FRAC);
        end
      end
    end
    since_reset++;
  end
end

// Follow the sequencer's regulator bookkeeping for this cycle
function automatic void step_vforce();
  int unsigned code;
  int unsigned start;
  int unsigned step;
  for (int r = 0; r < NUM_RAILS; r++) begin
    code = vreg_code[r*VCODE_W+:VCODE_W];
    if (!rst_n) begin
      vf_floor[r] = 0;
      vf_high[r] = (1 << VCODE_W) - 1;
      vf_known[r] = 1'b0;
      vf_settle_left[r] = 0;
      vf_ramping[r] = 1'b0;
      vf_acked[r] = 1'b0;
      vf_distance[r] = 0;
    end else begin
      // Slew wait of the previous acknowledge
      // Hold an unknown rail at its highest code through the settle count as well. The
      // sequencer chapter narrows the bounds settle + 5 cycles after the slew, and
      // opstate.vforce adds one register.
      if (vf_settle_left[r] != 0) begin
        vf_settle_left[r]--;
        if (vf_settle_left[r] == 0) begin
          vf_floor[r] = vf_code[r];
          vf_high[r] = vf_code[r];
          vf_known[r] = 1'b1;
          vf_settled_from[r] = cycle + VF_SLEW_SLACK;
        end
      end else if (vf_ramping[r]) begin
        step = (slew_step == 0) ? 1 : slew_step;
        vf_distance[r] = (vf_distance[r] > step) ? vf_distance[r] - step : 0;
        if (vf_distance[r] == 0) begin
          vf_ramping[r] = 1'b0;
          if (vf_known[r]) begin
            vf_floor[r] = vf_code[r];
            vf_high[r] = vf_code[r];
            vf_settled_from[r] = cycle + VF_SLEW_SLACK;
          end else begin
            vf_settle_left[r] = SEQ_SETTLE + 6;
          end
        end
      end

      // Request issued
      if (vreg_req[r] && !vf_prev_req[r]) begin
        vf_setpoint[r] = code;
        if (code > vf_high[r]) vf_high[r] = code;
        if (code < vf_floor[r]) vf_floor[r] = code;
        vf_acked[r] = 1'b0;
      end

      // Acknowledge taken, start the modelled slew. The model follows the
      // acknowledged code, so a new request leaves the value in force as it
      // is until its acknowledge.
      if (vreg_req[r] && vreg_ack[r] && !vf_acked[r]) begin
        vf_acked[r] = 1'b1;
        vf_code[r] = vf_setpoint[r];
        start = (vf_setpoint[r] > vf_floor[r]) ? vf_floor[r] : vf_high[r];
        vf_up[r] = vf_setpoint[r] > start;
        vf_distance[r] = longint'(vf_up[r] ? vf_setpoint[r] - start : start - vf_setpoint[r]) *
            VRAIL_PER_VCODE * 256;
        vf_ramping[r] = 1'b1;
      end

      // Request dropped without an acknowledge
      if (!vreg_req[r] && vf_prev_req[r] && !vf_acked[r]) vf_known[r] = 1'b0;
    end
    vf_prev_req[r] = rst_n && vreg_req[r];

    // Voltage in force
    // Highest code since the last clean handshake, which reset sets to the top code
    if (!vf_known[r]) vf_value[r] = vf_high[r] * VRAIL_PER_VCODE;
    else if (vf_ramping[r] && vf_up[r])
      vf_value[r] = vf_code[r] * VRAIL_PER_VCODE - int'(vf_distance[r] >> 8);
    else if (vf_ramping[r]) vf_value[r] = vf_code[r] * VRAIL_PER_VCODE + int'(vf_distance[r] >> 8);
    else vf_value[r] = vf_code[r] * VRAIL_PER_VCODE;
  end
endfunction

// Follow CTRL.LOOP_EN writes that complete at this edge
always @(posedge clk) begin
  if (!rst_n) begin
    loop_running <= 1'b0;
  end else if (psel && penable && pready && pwrite && !pslverr && pstrb[0] && paddr == 16'h0008) begin
    if (pwdata[0] && !loop_running) begin
      period_start <= cycle + 2;
      if (logging) $fdisplay(log_fd, "enable %0d first_period %0d", cycle, cycle + 2);
    end
    loop_running <= pwdata[0];
  end
end

// Log every accepted APB transfer. A read is logged with its setup cycle, and
// a transfer whose access phase is the first cycle after reset counts that
// cycle as its setup.
longint unsigned apb_setup_cycle;
bit apb_was_reset;

initial begin
  apb_setup_cycle = 0;
  apb_was_reset   = 1'b1;
end

always @(posedge clk) begin
  if (rst_n && psel && (!penable || apb_was_reset)) apb_setup_cycle = cycle;
  if (logging && rst_n && !apb_was_reset && psel && penable && pready && !pslverr) begin
    if (pwrite) $fdisplay(log_fd, "write %0d %0h %0h %0h", cycle, paddr, pwdata, pstrb);
    else $fdisplay(log_fd, "read %0d %0h %0h", apb_setup_cycle, paddr, prdata);
  end
  apb_was_reset = !rst_n;
end

// Cycle of the k-th period start after the last enable
function automatic longint unsigned period_cycle(longint unsigned k);
  return period_start + k * PERIOD_CYCLES;
endfunction

// Log every request and acknowledge at the device ports. An acknowledge
// that rises while its request is low is logged as stray. The acknowledge of
// the cycle before is taken as high through reset, so one that is already
// high when reset ends does not count, as in the sequencer.
logic [NUM_RAILS-1:0] logged_vreq;
logic [NUM_RAILS-1:0] logged_vack;
logic [NUM_CORES-1:0] logged_creq;
logic [NUM_CORES-1:0] logged_cack;
logic [NUM_RAILS-1:0] previous_vack;
logic [NUM_CORES-1:0] previous_cack;

always @(posedge clk) begin
  if (logging && rst_n) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vreg_req[r] && !logged_vreq[r])
        $fdisplay(log_fd, "event %0d vreq %0d %0d", cycle, r, vreg_code[r*VCODE_W+:VCODE_W]);
      if (vreg_req[r] && vreg_ack[r] && !logged_vack[r])
        $fdisplay(log_fd, "event %0d vack %0d 0", cycle, r);
      if (!vreg_req[r] && vreg_ack[r] && !previous_vack[r])
        $fdisplay(log_fd, "event %0d vstray %0d 0", cycle, r);
    end
    for (int c = 0; c < core_count; c++) begin
      if (clkgen_req[c] && !logged_creq[c]) begin
        $fdisplay(log_fd, "event %0d creq %0d %0d", cycle, c, clk_code_level(
                  clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]));
      end
      if (clkgen_req[c] && clkgen_ack[c] && !logged_cack[c])
        $fdisplay(log_fd, "event %0d cack %0d 0", cycle, c);
      if (!clkgen_req[c] && clkgen_ack[c] && !previous_cack[c])
        $fdisplay(log_fd, "event %0d cstray %0d 0", cycle, c);
    end
  end
  logged_vreq <= rst_n ? vreg_req : '0;
  logged_vack <= rst_n ? (vreg_req & vreg_ack) : '0;
  logged_creq <= rst_n ? clkgen_req : '0;
  logged_cack <= rst_n ? (clkgen_req & clkgen_ack) : '0;
  previous_vack <= rst_n ? vreg_ack : '1;
  previous_cack <= rst_n ? clkgen_ack : '1;
end

// Tell whether a TABLE_CTRL.SWAP write completes at this edge
function automatic bit swap_write_now();
  return psel && penable && pready && pwrite && !pslverr && pprot[0] && pstrb[0] && pwdata[0] &&
      paddr == 16'h0010;
endfunction

// Apply one sample to the filter model
function automatic void filter_sample(int unsigned core, int unsigned code);
  int signed difference;
  if (!filter_seen[core]) begin
    filter_state[core] = code << TEMP_FILT_FRAC;
    filter_seen[core]  = 1'b1;
  end else begin
    difference = int'(code << TEMP_FILT_FRAC) - int'(filter_state[core]);
    filter_state[core] = int'(filter_state[core]) + (difference >>> cfg_filt_shift);
  end
endfunction

// Record the plant power of every cycle
always @(negedge clk) begin
  power_trace.push_back(u_plant.package_power);
end

// Open the window log of this test
task automatic open_log(string test_name);
  string build_dir;
  string path;
  if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = "build/test";
  path   = $sformatf("%s/top/%s_%s.log", build_dir, test_name, BUILD);
  log_fd = $fopen(path, "w");
  if (log_fd == 0) begin
    report_error($sformatf("cannot write %s", path));
    return;
  end
  $fdisplay(log_fd, "build %s cores %0d rails %0d events %0d", BUILD, NUM_CORES, NUM_RAILS,
            NUM_EVENTS);
  logging = 1'b1;
  $display("tb: logging windows to %s", path);
endtask

// Write the filtered temperature of every core as the block sees it this cycle
function automatic void log_temps();
  string line;
  line = $sformatf("temps %0d", cycle);
  for (int c = 0; c < core_count; c++) begin
    line = {line, $sformatf(" %0d", filter_state[c] >> TEMP_FILT_FRAC)};
  end
  $fdisplay(log_fd, "%s", line);
endfunction

// Write the inputs of one window
function automatic void log_window(int unsigned temps[NUM_CORES]);
  string line;
  $fdisplay(log_fd, "window %0d close %0d bank %0d", window_index, cycle, active_bank_tag);
  logged_window = int'(window_index);
  for (int r = 0; r < NUM_RAILS; r++) begin
    $fdisplay(log_fd, "rail %0d vsum %0d v2sum %0d steady %0d", r, window_vsum[r], window_v2sum[r],
              window_steady[r]);
    $fdisplay(log_fd, "vforce %0d vsum %0d v2sum %0d", r, force_vsum[r], force_v2sum[r]);
  end
  for (int c = 0; c < core_count; c++) begin
    line = $sformatf("core %0d powered %0d temp %0d counts", c, window_powered[c], temps[c]);
    for (int e = 0; e < event_count; e++) line = {line, $sformatf(" %0d", window_counts[c][e])};
    $fdisplay(log_fd, "%s", line);
  end
  line = "fsum";
  for (int c = 0; c < core_count; c++) line = {line, $sformatf(" %0d", window_fsum[c])};
  $fdisplay(log_fd, "%s", line);
  line = "wsum";
  for (int c = 0; c < core_count; c++) line = {line, $sformatf(" %0d", window_wsum[c])};
  $fdisplay(log_fd, "%s", line);
endfunction

// Write the committed activity per clock of every core, which no register shows
always @(posedge clk) begin
  string line;
  if (rst_n && logging && u_dut.est.window_done && window_index > 0 &&
      logged_window == int'(window_index) - 1) begin
    line = $sformatf("estunit %0d", window_index - 1);
    for (int c = 0; c < core_count; c++) line = {line, $sformatf(" %0d", u_dut.est.act_unit[c])};
    $fdisplay(log_fd, "%s", line);
  end
end

// Average plant power over a span of cycles
function automatic real average_power(longint unsigned first, longint unsigned count);
  real total;
  longint unsigned last;
  total = 0.0;
  last  = first + count;
  if (last > power_trace.size()) last = power_trace.size();
  if (last <= first) return 0.0;
  for (longint unsigned i = first; i < last; i++) total += power_trace[i];
  return total / real'(last - first);
endfunction
