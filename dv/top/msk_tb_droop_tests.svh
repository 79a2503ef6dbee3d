// Droop response, ramp limiter and rail model tests

// Rail model, droop response and ramp limiter registers
localparam logic [15:0] REG_RM_OVERFLOW = 16'h0070;
localparam logic [15:0] REG_DROOP_STATUS = 16'h0078;
localparam logic [15:0] REG_RM_COEF = 16'h0800;
localparam logic [15:0] REG_RM_HORIZON = 16'h0A00;
localparam logic [15:0] REG_RM_CTRL = 16'h0A04;
localparam logic [15:0] REG_DROOP_STRETCH = 16'h0A40;
localparam logic [15:0] REG_DROOP_THROTTLE = 16'h0A44;
localparam logic [15:0] REG_DROOP_PERSIST = 16'h0A48;
localparam logic [15:0] REG_DROOP_RELEASE = 16'h0A4C;
localparam logic [15:0] REG_RAMP_CONCURRENT = 16'h0A80;
localparam logic [15:0] REG_RAMP_BUCKET = 16'h0A84;
localparam logic [15:0] REG_RAMP_REFILL = 16'h0A88;
localparam logic [15:0] REG_RAMP_TIME = 16'h0A8C;
localparam logic [15:0] REG_RAMP_AGE = 16'h0A90;
localparam logic [15:0] REG_RAMP_STEP = 16'h0AC0;
localparam int unsigned RM_STRIDE = 32'h40;
localparam int unsigned CORE_DROOP = 32'h800;
localparam int unsigned RAIL_VMODEL = 32'h100;
localparam int unsigned RAIL_VDROOP = 32'h104;
localparam int unsigned RAIL_MARGIN = 32'h108;
localparam int unsigned RAMP_STATE = 32'h10C;
localparam int unsigned RAMP_TOKENS = 32'h110;
localparam int unsigned IRQ_RM_OVERFLOW = 10;
localparam int unsigned IRQ_DROOP = 11;

// Ramp limiter timing: a lone request is granted five cycles after it rises
localparam int unsigned RAMP_FIRST_GRANT = 4;
localparam int unsigned RAMP_PIPE = 2;

// Grant to grant when the next decision waits for the slot of the first: the slot is free one
// cycle after its hold, and that decision's grant follows RAMP_PIPE cycles later
localparam int unsigned RAMP_SLOT_GAP = RAMP_PIPE + 1;

// Rail model timing: outputs change 11 cycles after the sample of a step
localparam int unsigned RM_OUTPUT_DELAY = 11;

// Rail circuit and model coefficients from the prepared rail file
real rail_step_terms[10];
logic [31:0] rail_coef_regs[RM_TERMS];
bit rail_file_loaded;

initial begin
  rail_file_loaded = 1'b0;
  for (int i = 0; i < 10; i++) rail_step_terms[i] = 0.0;
  for (int i = 0; i < int'(RM_TERMS); i++) rail_coef_regs[i] = '0;
end

// Read the rail circuit, its one-cycle terms, one model step and the coefficients
task automatic load_rail_plant(string build_dir);
  string path;
  string kind;
  int fd;
  int found;
  int index;
  logic [31:0] value;
  real r_ohm;
  real l_henry;
  real c_farad;
  real cycle_terms[8];
  int lines;

  path  = $sformatf("%s/top/rail_plant.txt", build_dir);
  fd    = $fopen(path, "r");
  lines = 0;
  if (fd == 0) begin
    report_error($sformatf("cannot read %s (run prepare.py first)", path));
    return;
  end
  while (!$feof(
      fd
  )) begin
    found = $fscanf(fd, "%s", kind);
    if (found != 1) break;
    case (kind)
      "rlc":   found = $fscanf(fd, "%f %f %f", r_ohm, l_henry, c_farad);
      "cycle": begin
        for (int i = 0; i < 8; i++) found = $fscanf(fd, "%f", cycle_terms[i]);
      end
      "step": begin
        for (int i = 0; i < 10; i++) found = $fscanf(fd, "%f", rail_step_terms[i]);
      end
      "coef": begin
        found = $fscanf(fd, "%d %h", index, value);
        if (index < int'(RM_TERMS)) rail_coef_regs[index] = value;
      end
      default: report_error($sformatf("%s: unknown line %s", path, kind));
    endcase
    if (found < 1) report_error($sformatf("%s: unreadable %s line", path, kind));
    lines++;
  end
  $fclose(fd);
  if (lines != 3 + RM_TERMS) begin
    report_error($sformatf("%s: %0d lines, expected %0d", path, lines, 3 + RM_TERMS));
    return;
  end
  u_rail.set_circuit(cycle_terms);
  rail_file_loaded = 1'b1;
  $display("tb: loaded %s (R %.3f mOhm, L %.1f pH, C %.2f uF)", path, r_ohm * 1.0e3,
           l_henry * 1.0e12, c_farad * 1.0e6);
endtask

// Device requests as they rise at the ports, logged for every test
longint unsigned clock_rise_cycle[$];
int unsigned clock_rise_core[$];
int unsigned clock_rise_level[$];
int unsigned clock_rise_from[$];
longint unsigned vreg_rise_cycle[$];
int unsigned vreg_rise_rail[$];
int unsigned vreg_rise_code[$];
int unsigned vreg_rise_before[$];
logic [NUM_CORES-1:0] clock_req_seen;
logic [NUM_RAILS-1:0] vreg_req_seen;
int unsigned vreg_last_code[NUM_RAILS];

initial begin
  clock_req_seen = '0;
  vreg_req_seen  = '0;
  for (int r = 0; r < NUM_RAILS; r++) vreg_last_code[r] = 0;
end

always @(posedge clk) begin
  int level;
  if (rst_n) begin
    for (int c = 0; c < core_count; c++) begin
      if (clkgen_req[c] && !clock_req_seen[c]) begin
        level = clk_code_level(clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]);
        clock_rise_cycle.push_back(cycle);
        clock_rise_core.push_back(c);
        clock_rise_level.push_back((level < 0) ? 99 : level);
        clock_rise_from.push_back(u_clkgen.level[c]);
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vreg_req[r] && !vreg_req_seen[r]) begin
        vreg_rise_cycle.push_back(cycle);
        vreg_rise_rail.push_back(r);
        vreg_rise_code.push_back(vreg_code[r*VCODE_W+:VCODE_W]);
        vreg_rise_before.push_back(vreg_last_code[r]);
        vreg_last_code[r] = vreg_code[r*VCODE_W+:VCODE_W];
      end
    end
  end
  clock_req_seen <= rst_n ? clkgen_req : '0;
  vreg_req_seen  <= rst_n ? vreg_req : '0;
end

// Check that no rail starts a voltage decrease while one of its cores is stretched
logic [NUM_CORES-1:0] stretch_before;
logic [NUM_RAILS-1:0] hold_req_before;
int unsigned hold_last_code[NUM_RAILS];
longint unsigned decreases_seen;
longint unsigned decreases_after_droop;
longint unsigned last_stretch_cycle[NUM_RAILS];

initial begin
  stretch_before = '0;
  decreases_seen = 0;
  decreases_after_droop = 0;
  hold_req_before = '0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    last_stretch_cycle[r] = 0;
    hold_last_code[r] = 0;
  end
end

always @(posedge clk) begin
  int unsigned code;
  if (rst_n) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      code = vreg_code[r*VCODE_W+:VCODE_W];
      if (vreg_req[r] && !hold_req_before[r] && code < hold_last_code[r]) begin
        decreases_seen++;
        for (int c = 8 * r; c < 8 * r + 8 && c < NUM_CORES; c++) begin
          if (stretch_before[c]) begin
            report_error($sformatf(
                         "rail %0d decrease to code %0d issued at cycle %0d while core %0d was stretched",
                         r,
                         code,
                         cycle,
                         c
                         ));
          end
        end
        if (cycle < last_stretch_cycle[r] + 64) decreases_after_droop++;
      end
      if (vreg_req[r] && !hold_req_before[r]) hold_last_code[r] = code;
    end
    for (int c = 0; c < core_count; c++) if (clk_stretch[c]) last_stretch_cycle[c/8] = cycle;
  end
  stretch_before  <= rst_n ? clk_stretch : '0;
  hold_req_before <= rst_n ? vreg_req : '0;
end

// Forget the logged requests
function automatic void clear_request_log();
  clock_rise_cycle.delete();
  clock_rise_core.delete();
  clock_rise_level.delete();
  clock_rise_from.delete();
  vreg_rise_cycle.delete();
  vreg_rise_rail.delete();
  vreg_rise_code.delete();
  vreg_rise_before.delete();
endfunction

// Program the droop thresholds, release levels and times
task automatic program_droop(int unsigned stretch_threshold, int unsigned stretch_release,
                             int unsigned throttle_threshold, int unsigned throttle_release,
                             int unsigned persist, int unsigned release_cycles);
  u_apb.write(REG_DROOP_STRETCH, {20'h0, 4'(stretch_release), 4'h0, 4'(stretch_threshold)});
  u_apb.write(REG_DROOP_THROTTLE, {20'h0, 4'(throttle_release), 4'h0, 4'(throttle_threshold)});
  u_apb.write(REG_DROOP_PERSIST, 32'(persist));
  u_apb.write(REG_DROOP_RELEASE, 32'(release_cycles));
  $display(
      "tb: cycle %0d droop stretch %0d/%0d, throttle %0d/%0d (threshold/release), persist %0d, release %0d",
      cycle, stretch_threshold, stretch_release, throttle_threshold, throttle_release, persist,
      release_cycles);
endtask

// Settings of the ramp limiter, as the tests program them
int unsigned ramp_max;
int unsigned ramp_time;
int unsigned ramp_size;
int unsigned ramp_rate;
int unsigned ramp_steps[NUM_LEVELS];

initial ramp_reset_values();

// Program the ramp limiter and keep a copy of its settings
task automatic program_ramp(int unsigned max_slots, int unsigned time_cycles, int unsigned size,
                            int unsigned rate, int unsigned step_per_level);
  u_apb.write(REG_RAMP_CONCURRENT, 32'(max_slots));
  u_apb.write(REG_RAMP_TIME, 32'(time_cycles));

  // Keep every request unaged, so that the burst bound and the predicted grants hold
  u_apb.write(REG_RAMP_AGE, 32'hFFFF);
  u_apb.write(REG_RAMP_BUCKET, 32'(size));
  u_apb.write(REG_RAMP_REFILL, 32'(rate));
  for (int l = 0; l < NUM_LEVELS; l++) begin
    u_apb.write(REG_RAMP_STEP + 16'(4 * l), 32'(l * step_per_level));
    ramp_steps[l] = l * step_per_level;
  end
  ramp_max  = max_slots;
  ramp_time = time_cycles;
  ramp_size = size;
  ramp_rate = rate;
  $display("tb: cycle %0d ramp limiter %0d slots for %0d cycles, bucket 0x%0h, refill 0x%0h",
           cycle, max_slots, time_cycles, size, rate);
  $display("tb: ramp steps 0x%0h per level, grant bound %0d cycles", step_per_level, ramp_bound());
endtask

// Forget the ramp settings after a reset
function automatic void ramp_reset_values();
  ramp_max  = 1;
  ramp_time = 32'hFFFF;
  ramp_size = 32'h7FF_FFFF;
  ramp_rate = 1;
  for (int l = 0; l < NUM_LEVELS; l++) ramp_steps[l] = 32'h0F_FFFF + 32'h10_0000 * l;
endfunction

// Keep the copy of settings that grant at once, as every test expects unless it programs its own
function automatic void ramp_open_values();
  ramp_max  = 8;
  ramp_time = 0;
  ramp_size = 32'h7FF_FFFF;
  ramp_rate = 32'hFF_FFFF;
  for (int l = 0; l < NUM_LEVELS; l++) ramp_steps[l] = 0;
endfunction

// Open a limiter left at its reset values: eight slots, no hold, the largest refill and no steps.
// The reset values let a rail grant nothing for a very long time, so software sets these
// before it wakes a core or enables the loop.
task automatic open_ramp_after_reset();
  logic [31:0] slots;
  logic [31:0] hold;
  u_apb.read(REG_RAMP_CONCURRENT, slots);
  u_apb.read(REG_RAMP_TIME, hold);
  if (slots == 32'd1 && hold == 32'hFFFF) begin
    u_apb.write(REG_RAMP_CONCURRENT, 32'd8);
    u_apb.write(REG_RAMP_TIME, 32'd0);
    u_apb.write(REG_RAMP_REFILL, 32'hFF_FFFF);
    for (int l = 0; l < NUM_LEVELS; l++) u_apb.write(REG_RAMP_STEP + 16'(4 * l), 32'd0);
    ramp_open_values();
    $display("tb: cycle %0d ramp limiter opened from its reset values", cycle);
  end else if (slots == 32'd8 && hold == 32'd0) begin
    ramp_open_values();
  end
endtask

// Worst-case grant latency of the ramp chapter for the present settings
function automatic int unsigned ramp_bound();
  longint unsigned slots;
  longint unsigned largest;
  longint unsigned refill_wait;
  longint unsigned gap;
  longint unsigned extra;
  longint unsigned first;
  slots   = (ramp_max == 0) ? 1 : ramp_max;
  largest = 0;
  for (int l = 0; l < NUM_LEVELS; l++) if (ramp_steps[l] > largest) largest = ramp_steps[l];
  if (ramp_size < largest) largest = ramp_size;
  refill_wait = (largest == 0) ? 0 : (largest + ramp_rate - 1) / ramp_rate;
  gap = 2 + ((refill_wait > 1) ? refill_wait : 1);
  extra = (ramp_time + 3 > slots * gap) ? ramp_time + 3 - slots * gap : 0;
  first = 2;
  if (refill_wait > first) first = refill_wait;
  if (ramp_time > first) first = ramp_time;
  return int'(2 + first + 23 * gap + (23 / slots) * extra);
endfunction

// Read one core's droop word
task automatic read_core_droop(int unsigned core, output logic [31:0] data);
  u_apb.read(core_reg(core, CORE_DROOP), data);
endtask

// Expected droop word of a core from the checker's model
function automatic logic [31:0] model_droop_word(int unsigned core);
  logic [31:0] word;
  word = '0;
  word[3:0] = 4'(u_droop.cap[core]);
  word[4] = u_droop.stretch[core];
  word[5] = u_droop.throttle[core];
  word[6] = u_droop.stretch[core];
  word[7] = u_droop.stretch[core] || u_droop.throttle[core] || u_droop.cap[core] != 15;
  word[15:8] = 8'(u_droop.escalations[core]);
  return word;
endfunction

`include "msk_tb_droop_cases.svh"
`include "msk_tb_droop_warm_cases.svh"
`include "msk_tb_ramp_cases.svh"
`include "msk_tb_rail_cases.svh"
`include "msk_tb_seq_cases.svh"

// Run a test of this file, telling whether the name is one of them
task automatic run_droop_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "droop_latency": test_droop_latency();
    "droop_escalate": test_droop_escalate();
    "droop_vdown": test_droop_vdown();
    "droop_reset": test_droop_reset();
    "droop_warm_cap": test_droop_warm_cap();
    "ramp_stagger": test_ramp_stagger();
    "rail_model": test_rail_model();
    "seq_hold_raise": test_seq_hold_raise();
    "seq_droop_charge": test_seq_droop_charge();
    "seq_withdraw": test_seq_withdraw();
    "seq_init_faults": test_seq_init_faults();
    "seq_fault_moves": test_seq_fault_moves();
    "seq_init_caps": test_seq_init_caps();
    "droop_to_zero": test_droop_to_zero();
    default: known = 1'b0;
  endcase
endtask
