// Ramp limiter tests

// Predicted decisions of one rail whose requests all rise in one cycle
longint unsigned predicted_grant[$];
int unsigned predicted_index[$];
longint unsigned predicted_first;
int unsigned predicted_tokens[$];

// Run the limiter rules of one rail from its first granting decision, with
// each request's own step. The bucket is full and no slot is in use then, so
// the first decision picks the first request in pointer order, which is the
// request granted first.
function automatic void predict_rail(longint unsigned first_decision, int unsigned indices[$],
                                     int unsigned steps[$]);
  longint unsigned tokens;
  longint unsigned charge;
  longint unsigned slot_free[$];
  longint unsigned last_decision;
  longint unsigned t;
  int unsigned pending[$];
  int unsigned pointer;
  int unsigned winner;
  int unsigned active;
  int unsigned slots;
  int unsigned index;
  bit decided;
  bit found;

  predicted_grant.delete();
  predicted_index.delete();
  predicted_tokens.delete();
  predicted_first = first_decision;
  slots = (ramp_max == 0) ? 1 : ramp_max;
  tokens = ramp_size;
  last_decision = 0;
  decided = 1'b0;
  pointer = (indices.size() > 0) ? indices[0] : 0;
  winner = 0;
  foreach (indices[i]) pending.push_back(i);
  t = first_decision;
  while ((pending.size() > 0 || t <= last_decision + 2 * RAMP_PIPE) &&
         t < first_decision + 200000) begin
    predicted_tokens.push_back(tokens);

    // Decide unless the last grant cancels this cycle
    if (!decided || t > last_decision + 2) begin
      active = 0;
      foreach (slot_free[i]) if (t < slot_free[i]) active++;
      found = 1'b0;
      if (active < slots) begin
        for (int offset = 0; offset < 24 && !found; offset++) begin
          index = (pointer + offset) % 24;
          foreach (pending[p]) begin
            if (!found && indices[pending[p]] == index &&
                (steps[pending[p]] <= tokens || tokens >= ramp_size)) begin
              found  = 1'b1;
              winner = pending[p];
              pending.delete(p);
            end
          end
        end
      end
      if (found) begin
        predicted_grant.push_back(t + RAMP_PIPE);
        predicted_index.push_back(indices[winner]);
        last_decision = t;
        decided = 1'b1;
        pointer = (indices[winner] + 1) % 24;
        if (ramp_time != 0) slot_free.push_back(t + RAMP_SLOT_GAP + ramp_time);
      end
    end

    // Charge two cycles after a grant, then refill
    charge = 0;
    if (decided && t == last_decision + 2) begin
      charge = (steps[winner] < tokens) ? steps[winner] : tokens;
    end
    tokens = tokens - charge + ramp_rate;
    if (tokens > ramp_size) tokens = ramp_size;
    t++;
  end
  predicted_tokens.push_back(tokens);
endfunction

// Tokens of the predicted rail in a cycle, full before its first decision
function automatic longint unsigned predicted_tokens_at(longint unsigned when);
  longint unsigned past;
  longint unsigned tokens;
  if (when < predicted_first) return ramp_size;
  if (when - predicted_first < predicted_tokens.size()) begin
    return predicted_tokens[when-predicted_first];
  end

  // Refill after the last predicted cycle, with no grant left to charge
  past   = when - predicted_first - predicted_tokens.size() + 1;
  tokens = predicted_tokens[$] + past * ramp_rate;
  return (tokens > ramp_size) ? ramp_size : tokens;
endfunction

// Many cores of every rail raised at once through one slot and a small bucket
task automatic test_ramp_stagger();
  localparam int unsigned HOT_LEVEL = 2;
  localparam int unsigned STEP_PER_LEVEL = 32'h1000;
  int unsigned slot;
  int unsigned size;
  int unsigned rate;
  int unsigned start_level[NUM_CORES];
  int unsigned longest_before[NUM_RAILS];
  int unsigned step;
  int unsigned rail_level;
  int unsigned expected_count;
  int unsigned bound;
  int unsigned request_index[$];
  int unsigned request_step[$];
  int unsigned errors_before;
  longint unsigned raised_at[$];
  int unsigned raised_core[$];
  longint unsigned request_cycle;
  longint unsigned limit;
  longint unsigned waiting;
  longint unsigned active;
  longint unsigned longest;
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  longint unsigned poll_cycle[$];
  logic [31:0] poll_state[$];
  logic [31:0] poll_tokens[$];
  logic [31:0] word;
  bit quiet;
  bit done;
  int unsigned raises;

  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(6);
  wait_devices_quiet(20000, quiet);
  if (!quiet) report_error("devices still busy before the test");
  for (int c = 0; c < core_count; c++) start_level[c] = u_clkgen.level[c];
  $display("tb: cycle %0d core 0 at level %0d, core %0d at level %0d", cycle, start_level[0],
           NUM_CORES - 1, start_level[NUM_CORES-1]);

  for (int pass = 0; pass < 2; pass++) begin
    slot = (pass == 0) ? 40 : 16;
    size = (pass == 0) ? 32'h14000 : 32'hA000;
    rate = (pass == 0) ? 32'h400 : 32'h200;
    poll_cycle.delete();
    poll_state.delete();
    poll_tokens.delete();

    // Cap every core low through the external hot input
    u_apb.write(REG_THERM_HOT, {16'd16, 12'h0, 4'(HOT_LEVEL)});
    ext_hot_async = 1'b1;
    $display("tb: cycle %0d external hot raised, cores capped at level %0d", cycle, HOT_LEVEL);
    wait_periods(2);
    wait_devices_quiet(20000, quiet);
    for (int c = 0; c < core_count; c++) begin
      if (u_clkgen.level[c] > HOT_LEVEL) begin
        report_error($sformatf(
                     "core %0d at level %0d under the hot cap %0d", c, u_clkgen.level[c], HOT_LEVEL
                     ));
      end
    end

    // One slot per rail and a bucket of one and a half steps, then a bucket smaller than a step
    program_ramp(1, slot, size, rate, STEP_PER_LEVEL);
    bound = ramp_bound();
    wait_cycles(size / rate + 2 * slot);
    for (int r = 0; r < NUM_RAILS; r++) begin
      u_apb.read_check(rail_reg(r, RAMP_TOKENS), size, '1, "RAMP_TOKENS with a full bucket");
      u_apb.read(rail_reg(r, RAMP_STATE), word);
      if (word[11:0] != 0) begin
        report_error($sformatf("RAMP_STATE[%0d] 0x%08h with nothing to ramp", r, word));
      end
      longest_before[r] = word[31:16];
    end
    clear_request_log();

    // Release the cap and follow rail 0's limiter over the bus
    ext_hot_async = 1'b0;
    $display("tb: cycle %0d external hot released", cycle);
    expected_count = 0;
    for (int c = 0; c < core_count; c++) if (start_level[c] > HOT_LEVEL) expected_count++;
    limit = cycle + 2 * (VRAIL_PER_VCODE * 256 * 256) / slew_step + NUM_CORES * bound;
    addrs = new[2];
    addrs[0] = rail_reg(0, RAMP_STATE);
    addrs[1] = rail_reg(0, RAMP_TOKENS);
    do begin
      u_apb.read_burst(addrs, data, sampled);
      poll_cycle.push_back(sampled[0]);
      poll_state.push_back(data[0]);
      poll_cycle.push_back(sampled[1]);
      poll_tokens.push_back(data[1]);
      raises = 0;
      foreach (clock_rise_cycle[i]) if (clock_rise_level[i] > clock_rise_from[i]) raises++;
      done = raises >= expected_count;
    end while (!done && cycle < limit);
    wait_cycles(2 * slot + CLKGEN_RELOCK + 10);
    $display("tb: cycle %0d %0d clock increases of %0d expected, %0d reads of rail 0", cycle,
             raises, expected_count, poll_state.size());

    // Check every rail against its own prediction. While every core sits at
    // the hot cap the package is saturated and its integrator is held at the
    // priced sum, so the first allocation after the release may give a core a
    // level below its start level, and cores of one rail different levels.
    // Each request is charged the step from the hot cap to its own level.
    for (int r = 0; r < NUM_RAILS; r++) begin
      raised_at.delete();
      raised_core.delete();
      request_index.delete();
      request_step.delete();
      foreach (clock_rise_cycle[i]) begin
        if (clock_rise_core[i] / 8 != r || clock_rise_level[i] <= clock_rise_from[i]) continue;
        raised_at.push_back(clock_rise_cycle[i]);
        raised_core.push_back(clock_rise_core[i]);
        request_index.push_back(clock_rise_core[i] % 8);
        rail_level = clock_rise_level[i];
        step = (ramp_steps[rail_level] > ramp_steps[HOT_LEVEL]) ?
            ramp_steps[rail_level] - ramp_steps[HOT_LEVEL] : 0;
        request_step.push_back(step);
        $display("tb: rail %0d core %0d raised from level %0d to %0d in cycle %0d, step 0x%0h", r,
                 clock_rise_core[i], clock_rise_from[i], rail_level, clock_rise_cycle[i], step);
        if (rail_level > start_level[clock_rise_core[i]]) begin
          report_error($sformatf(
                       "core %0d raised to level %0d, above its start level %0d",
                       clock_rise_core[i],
                       rail_level,
                       start_level[clock_rise_core[i]]
                       ));
        end
        if (clock_rise_from[i] != HOT_LEVEL) begin
          report_error($sformatf(
                       "core %0d raised from level %0d, expected %0d",
                       clock_rise_core[i],
                       clock_rise_from[i],
                       HOT_LEVEL
                       ));
        end
      end
      if (raised_at.size() != 8) begin
        report_error($sformatf("rail %0d: %0d clock increases, expected 8", r, raised_at.size()));
        continue;
      end

      // No two increases of a rail start within the slot time
      for (int i = 1; i < 8; i++) begin
        if (raised_at[i] - raised_at[i-1] < slot) begin
          report_error($sformatf(
                       "rail %0d: increases of cores %0d and %0d start %0d cycles apart, under %0d",
                       r,
                       raised_core[i-1],
                       raised_core[i],
                       raised_at[i] - raised_at[i-1],
                       slot
                       ));
        end
      end

      // Grant times and order from the bucket, slot and pointer, from the first grant on
      predict_rail(raised_at[0] - 1 - RAMP_PIPE, request_index, request_step);
      request_cycle = raised_at[0] - 1 - RAMP_FIRST_GRANT;
      errors_before = error_count;
      if (predicted_grant.size() != 8) begin
        report_error($sformatf("rail %0d: %0d grants predicted, expected 8", r,
                               predicted_grant.size()));
      end
      for (int i = 0; i < 8; i++) begin
        if (i < predicted_grant.size() && raised_at[i] - 1 != predicted_grant[i]) begin
          report_error($sformatf(
                       "rail %0d: grant %0d in cycle %0d, expected %0d from the bucket and slot",
                       r,
                       i + 1,
                       raised_at[i] - 1,
                       predicted_grant[i]
                       ));
        end
        if (i < predicted_index.size() && raised_core[i] != predicted_index[i] + 8 * r) begin
          report_error($sformatf(
                       "rail %0d: grant %0d to core %0d, expected core %0d",
                       r,
                       i + 1,
                       raised_core[i],
                       predicted_index[i] + 8 * r
                       ));
        end
        if (raised_at[i] - 1 > request_cycle + bound) begin
          report_error($sformatf(
                       "rail %0d: grant %0d waited %0d cycles, above the bound %0d",
                       r,
                       i + 1,
                       raised_at[i] - 1 - request_cycle,
                       bound
                       ));
        end
      end
      $display("tb: rail %0d grants from cycle %0d, %0d cycles from the first to the last, %s", r,
               raised_at[0] - 1, raised_at[7] - raised_at[0], verdict(error_count == errors_before
               ));

      // Rail 0's state over the bus
      if (r != 0) continue;
      errors_before = error_count;
      foreach (poll_state[i]) begin
        waiting = 0;
        active  = 0;
        longest = longest_before[0];
        foreach (raised_at[n]) begin
          if (poll_cycle[2*i] >= request_cycle + 1 && raised_at[n] - 1 > poll_cycle[2*i] - 1)
            waiting++;
          if (raised_at[n] - 1 < poll_cycle[2*i] && poll_cycle[2*i] <= raised_at[n] - 1 + slot)
            active++;
          if (raised_at[n] - 1 + 2 <= poll_cycle[2*i] && raised_at[n] - 1 - request_cycle > longest) begin
            longest = raised_at[n] - 1 - request_cycle;
          end
        end
        word = {16'(longest), 4'h0, 4'(active), 3'h0, 5'(waiting)};
        if (poll_state[i] != word && error_count < errors_before + 10) begin
          report_error($sformatf(
                       "RAMP_STATE[0] in cycle %0d reads 0x%08h, expected 0x%08h",
                       poll_cycle[2*i],
                       poll_state[i],
                       word
                       ));
        end
        if (poll_tokens[i] != predicted_tokens_at(
                poll_cycle[2*i+1]
            ) && error_count < errors_before + 10) begin
          report_error($sformatf(
                       "RAMP_TOKENS[0] in cycle %0d reads 0x%0h, expected 0x%0h",
                       poll_cycle[2*i+1],
                       poll_tokens[i],
                       predicted_tokens_at(
                           poll_cycle[2*i+1]
                       )
                       ));
        end
      end
      $display("tb: %0d reads of RAMP_STATE[0] and RAMP_TOKENS[0] %s", poll_state.size(), verdict(
               error_count == errors_before));
    end

    // Every core above the hot cap and at most at its level
    for (int c = 0; c < core_count; c++) begin
      if (u_clkgen.level[c] <= HOT_LEVEL || u_clkgen.level[c] > start_level[c]) begin
        report_error($sformatf(
                     "core %0d at level %0d after the release, expected above %0d and at most %0d",
                     c,
                     u_clkgen.level[c],
                     HOT_LEVEL,
                     start_level[c]
                     ));
      end
    end
  end
endtask

// Word for a comparison that held or not
function automatic string verdict(bit held);
  if (held) return "as predicted";
  return "NOT as predicted";
endfunction
