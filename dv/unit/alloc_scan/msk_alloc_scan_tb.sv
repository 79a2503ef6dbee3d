// Demand scan unit testbench

module msk_alloc_scan_tb #(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
);
  import msk_pkg::*;

  localparam int unsigned MAX_REPORTS = 12;
  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned ENTRY_W = $bits(demand_entry_t);
  localparam int unsigned NEWTON_CYCLES = 11;

  logic clk;
  logic rst_n = 1'b0;

  // Scan ports
  logic start = 1'b0;
  logic hold = 1'b0;
  power_t demand_price[NUM_CORES];
  power_t floor_price[NUM_CORES];
  power_t hold_price[NUM_CORES];
  power_t raise_price[NUM_CORES];
  power_t cut_price[NUM_CORES];
  power_t window_power[NUM_CORES];
  power_t previous_power[NUM_CORES];
  class_t class_id[NUM_CORES];
  level_t ceiling[NUM_CORES];
  level_t bank_ceiling[NUM_CORES];
  logic [NUM_CORES-1:0] can_raise;
  logic [NUM_CORES-1:0] can_cut;
  logic [NUM_CORES-1:0] raise_lifts;
  localparam int unsigned RAIL_HOLD_W = POWER_W + $clog2(NUM_CORES / NUM_RAILS);
  power_t cheap_raise;
  logic [RAIL_HOLD_W-1:0] rail_hold[NUM_RAILS];
  logic busy;
  demand_entry_t bank[NUM_CORES];
  key_t demand_total;
  key_t hold_total;
  logic [DEMAND_RECIP_W-1:0] demand_recip;
  logic [DEMAND_SHIFT_W-1:0] demand_shift;

  msk_alloc_scan #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .demand_price(demand_price),
      .floor_price(floor_price),
      .hold_price(hold_price),
      .raise_price(raise_price),
      .cut_price(cut_price),
      .window_power(window_power),
      .previous_power(previous_power),
      .class_id(class_id),
      .ceiling(ceiling),
      .can_raise(can_raise),
      .can_cut(can_cut),
      .raise_lifts(raise_lifts),
      .hold(hold),
      .busy(busy),
      .bank(bank),
      .bank_ceiling(bank_ceiling),
      .demand_total(demand_total),
      .hold_total(hold_total),
      .cheap_raise(cheap_raise),
      .rail_hold(rail_hold),
      .demand_recip(demand_recip),
      .demand_shift(demand_shift)
  );

  // Feed each core's class as its ceiling, so the bank carries a known value
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) ceiling[c] = level_t'(class_id[c]);
  end

  // Reciprocal pipeline on its own, for every mantissa
  key_t newton_total = '0;
  logic [DEMAND_RECIP_W-1:0] newton_recip;
  logic [DEMAND_SHIFT_W-1:0] newton_shift;

  msk_alloc_newton u_newton (
      .clk  (clk),
      .total(newton_total),
      .recip(newton_recip),
      .shift(newton_shift)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  int errors = 0;
  int cycle = 0;
  string build_dir;
  string test_name;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0d] MISMATCH %s", cycle, text);
  endfunction

  // Stimulus of one cycle
  logic [NUM_CORES*POWER_W-1:0] stim_price[7];
  logic [NUM_CORES*CLASS_W-1:0] stim_class;
  logic [NUM_CORES-1:0] stim_raise;
  logic [NUM_CORES-1:0] stim_cut;
  logic [NUM_CORES-1:0] stim_lift;
  logic [3:0] stim_rst;
  logic [3:0] stim_start;
  logic [3:0] stim_hold;

  // Expected outputs of one cycle
  logic [NUM_CORES*ENTRY_W-1:0] exp_bank;
  key_t exp_demand_total;
  key_t exp_hold_total;
  logic [DEMAND_RECIP_W-1:0] exp_recip;
  logic [DEMAND_SHIFT_W-1:0] exp_shift;
  power_t exp_cheap;
  logic [NUM_RAILS*RAIL_HOLD_W-1:0] exp_rail_hold;
  logic [3:0] exp_check;
  logic [3:0] exp_busy;
  bit have_bank = 1'b0;

  // Read stimulus lines up to and including the next cycle
  function automatic bit read_stim(int fd);
    string kind;
    int code;
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) return 1'b0;
      case (kind)
        "d": begin
          code = $fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h\n",
              stim_price[0],
              stim_price[1],
              stim_price[2],
              stim_price[3],
              stim_price[4],
              stim_price[5],
              stim_price[6],
              stim_class,
              stim_raise,
              stim_cut,
              stim_lift
          );
          if (code != 11) $fatal(1, "short input line at cycle %0d", cycle);
        end
        "s": begin
          code = $fscanf(fd, "%h %h %h\n", stim_rst, stim_start, stim_hold);
          if (code != 3) $fatal(1, "short cycle line at cycle %0d", cycle);
          return 1'b1;
        end
        default: $fatal(1, "unknown stimulus line '%s' at cycle %0d", kind, cycle);
      endcase
    end
  endfunction

  // Read expected lines up to and including the next cycle
  function automatic void read_exp(int fd);
    string kind;
    int code;
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "expected file ends early at cycle %0d", cycle);
      case (kind)
        "b": begin
          code = $fscanf(
              fd,
              "%h %h %h %h %h %h %h\n",
              exp_bank,
              exp_demand_total,
              exp_hold_total,
              exp_recip,
              exp_shift,
              exp_cheap,
              exp_rail_hold
          );
          if (code != 7) $fatal(1, "short bank line at cycle %0d", cycle);
          have_bank = 1'b1;
        end
        "e": begin
          code = $fscanf(fd, "%h %h\n", exp_check, exp_busy);
          if (code != 2) $fatal(1, "short expected line at cycle %0d", cycle);
          return;
        end
        default: $fatal(1, "unknown expected line '%s' at cycle %0d", kind, cycle);
      endcase
    end
  endfunction

  // Drive the inputs of one cycle
  task automatic apply_cycle();
    rst_n = stim_rst[0];
    start = stim_start[0];
    hold = stim_hold[0];
    can_raise = stim_raise;
    can_cut = stim_cut;
    raise_lifts = stim_lift;
    for (int c = 0; c < NUM_CORES; c++) begin
      demand_price[c] = stim_price[0][c*POWER_W+:POWER_W];
      floor_price[c] = stim_price[1][c*POWER_W+:POWER_W];
      hold_price[c] = stim_price[2][c*POWER_W+:POWER_W];
      raise_price[c] = stim_price[3][c*POWER_W+:POWER_W];
      cut_price[c] = stim_price[4][c*POWER_W+:POWER_W];
      window_power[c] = stim_price[5][c*POWER_W+:POWER_W];
      previous_power[c] = stim_price[6][c*POWER_W+:POWER_W];
      class_id[c] = stim_class[c*CLASS_W+:CLASS_W];
    end
  endtask

  // Compare the bank in force field by field
  task automatic compare_bank();
    demand_entry_t want;
    demand_entry_t seen;
    int reported;
    for (int c = 0; c < NUM_CORES; c++) begin
      want = exp_bank[c*ENTRY_W+:ENTRY_W];
      seen = bank[c];
      reported = errors;
      if (bank_ceiling[c] !== level_t'(want.class_id))
        fail($sformatf("core %0d ceiling %0h, expected %0h", c, bank_ceiling[c], want.class_id));
      if (seen !== want) begin
        if (seen.demand !== want.demand)
          fail($sformatf("core %0d demand %0h, expected %0h", c, seen.demand, want.demand));
        if (seen.hold !== want.hold)
          fail($sformatf("core %0d hold %0h, expected %0h", c, seen.hold, want.hold));
        if (seen.raise !== want.raise)
          fail($sformatf("core %0d raise %0h, expected %0h", c, seen.raise, want.raise));
        if (seen.saving !== want.saving)
          fail($sformatf("core %0d saving %0h, expected %0h", c, seen.saving, want.saving));
        if (seen.class_id !== want.class_id)
          fail($sformatf("core %0d class %0h, expected %0h", c, seen.class_id, want.class_id));
        if (seen.equal_key !== want.equal_key)
          fail($sformatf("core %0d equal key %0h, expected %0h", c, seen.equal_key, want.equal_key
               ));
        if (seen.priority_key !== want.priority_key)
          fail($sformatf(
               "core %0d priority key %0h, expected %0h", c, seen.priority_key, want.priority_key));
        if (seen.rail_key !== want.rail_key)
          fail($sformatf("core %0d rail key %0h, expected %0h", c, seen.rail_key, want.rail_key));
        if (seen.power_key !== want.power_key)
          fail($sformatf("core %0d power key %0h, expected %0h", c, seen.power_key, want.power_key
               ));
        if (seen.gradient_key !== want.gradient_key)
          fail($sformatf(
               "core %0d gradient key %0h, expected %0h", c, seen.gradient_key, want.gradient_key));
        if (seen.power_cut_key !== want.power_cut_key)
          fail($sformatf(
               "core %0d power cut key %0h, expected %0h", c, seen.power_cut_key, want.power_cut_key
               ));
        if (seen.gradient_cut_key !== want.gradient_cut_key)
          fail($sformatf(
               "core %0d gradient cut key %0h, expected %0h",
               c,
               seen.gradient_cut_key,
               want.gradient_cut_key
               ));
        if (seen.power_rank !== want.power_rank)
          fail($sformatf(
               "core %0d power rank %0d, expected %0d", c, seen.power_rank, want.power_rank));
        if (seen.power_cut_rank !== want.power_cut_rank)
          fail($sformatf(
               "core %0d power cut rank %0d, expected %0d",
               c,
               seen.power_cut_rank,
               want.power_cut_rank
               ));
        if (seen.gradient_cut_rank !== want.gradient_cut_rank)
          fail($sformatf(
               "core %0d gradient cut rank %0d, expected %0d",
               c,
               seen.gradient_cut_rank,
               want.gradient_cut_rank
               ));
        if (seen.can_raise !== want.can_raise || seen.can_cut !== want.can_cut)
          fail($sformatf(
               "core %0d raise and cut bits %b%b, expected %b%b",
               c,
               seen.can_raise,
               seen.can_cut,
               want.can_raise,
               want.can_cut
               ));
        if (seen.gradient_rank !== want.gradient_rank)
          fail($sformatf(
               "core %0d gradient rank %0d, expected %0d", c, seen.gradient_rank, want.gradient_rank
               ));

        // Report an entry that differs in a field not named above
        if (errors == reported) fail($sformatf("core %0d entry %0h, expected %0h", c, seen, want));
      end
    end
    if (demand_total !== exp_demand_total)
      fail($sformatf("demand total %0h, expected %0h", demand_total, exp_demand_total));
    if (hold_total !== exp_hold_total)
      fail($sformatf("hold total %0h, expected %0h", hold_total, exp_hold_total));
    if (cheap_raise !== exp_cheap)
      fail($sformatf("cheapest level raise %0h, expected %0h", cheap_raise, exp_cheap));
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (rail_hold[r] !== exp_rail_hold[r*RAIL_HOLD_W+:RAIL_HOLD_W])
        fail($sformatf("rail %0d held sum %0h, expected %0h", r, rail_hold[r],
                       exp_rail_hold[r*RAIL_HOLD_W+:RAIL_HOLD_W]));
    end
    if (demand_recip !== exp_recip || demand_shift !== exp_shift)
      fail($sformatf(
           "reciprocal (%0h, %0d), expected (%0h, %0d)",
           demand_recip,
           demand_shift,
           exp_recip,
           exp_shift
           ));
  endtask

  // Run the scan sequence cycle by cycle
  task automatic run_scan();
    int stim_fd;
    int exp_fd;
    int checked = 0;
    int starts = 0;
    int swaps = 0;
    bit was_busy = 1'b0;
    bit was_reset = 1'b1;
    string case_dir;
    string case_name;
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "+case= is required");
    case_dir = {build_dir, "/alloc_scan/", case_name};
    stim_fd  = $fopen({case_dir, "/stim"}, "r");
    exp_fd   = $fopen({case_dir, "/exp"}, "r");
    if (stim_fd == 0 || exp_fd == 0) $fatal(1, "cannot open files in %s", case_dir);

    forever begin
      @(posedge clk);
      #1;
      if (!read_stim(stim_fd)) break;
      read_exp(exp_fd);
      if (stim_start[0] && busy === 1'b1) fail("stimulus starts a scan while busy");
      apply_cycle();
      if (start) starts++;

      // Check outputs mid-cycle
      @(negedge clk);
      if (exp_check[0]) begin
        if (!have_bank) $fatal(1, "no expected bank before cycle %0d", cycle);
        checked++;
        if (busy !== exp_busy[0]) fail($sformatf("busy %b, expected %b", busy, exp_busy[0]));
        compare_bank();
      end
      if (was_busy && busy === 1'b0 && !was_reset) swaps++;
      was_busy  = busy === 1'b1;
      was_reset = rst_n !== 1'b1;
      cycle++;
      if (cycle > MAX_CYCLES) begin
        fail("cycle watchdog expired");
        break;
      end
      if (cycle % 500 == 0)
        $display("[%0d] running, %0d starts, %0d swaps, %0d errors", cycle, starts, swaps, errors);
    end
    $fclose(stim_fd);
    $fclose(exp_fd);
    $display("msk_alloc_scan_tb: %0d cycles checked, %0d starts, %0d swaps", checked, starts,
             swaps);
    if (checked == 0) fail("no cycle was checked");
    if (starts == 0) fail("no scan was started");
  endtask

  // Feed one demand total per cycle and compare each result when it leaves the pipeline
  task automatic run_recip();
    int stim_fd;
    int exp_fd;
    int fed = 0;
    int checked = 0;
    bit feeding = 1'b1;
    key_t total;
    logic [DEMAND_RECIP_W-1:0] line_recip;
    logic [DEMAND_SHIFT_W-1:0] line_shift;
    logic [DEMAND_RECIP_W-1:0] want_recip[$];
    logic [DEMAND_SHIFT_W-1:0] want_shift[$];
    int due[$];
    stim_fd = $fopen({build_dir, "/alloc_scan/recip/stim"}, "r");
    exp_fd  = $fopen({build_dir, "/alloc_scan/recip/exp"}, "r");
    if (stim_fd == 0 || exp_fd == 0) $fatal(1, "cannot open the reciprocal files");
    rst_n = 1'b1;

    forever begin
      @(posedge clk);
      #1;
      if (feeding) begin
        if ($fscanf(stim_fd, "%h\n", total) == 1) begin
          if ($fscanf(exp_fd, "%h %h\n", line_recip, line_shift) != 2)
            $fatal(1, "expected file ends early at total %0d", fed);
          newton_total = total;
          want_recip.push_back(line_recip);
          want_shift.push_back(line_shift);
          due.push_back(cycle + NEWTON_CYCLES);
          fed++;
        end else begin
          feeding = 1'b0;
        end
      end
      if (!feeding && due.size() == 0) break;

      @(negedge clk);
      if (due.size() != 0 && due[0] == cycle) begin
        void'(due.pop_front());
        line_recip = want_recip.pop_front();
        line_shift = want_shift.pop_front();
        if (newton_recip !== line_recip || newton_shift !== line_shift)
          fail($sformatf(
               "total %0d: reciprocal (%0h, %0d), expected (%0h, %0d)",
               checked,
               newton_recip,
               newton_shift,
               line_recip,
               line_shift
               ));
        checked++;
      end
      cycle++;
      if (cycle > MAX_CYCLES) begin
        fail("cycle watchdog expired");
        break;
      end
      if (cycle % 20000 == 0) $display("[%0d] running, %0d totals checked", cycle, checked);
    end
    $fclose(stim_fd);
    $fclose(exp_fd);
    $display("msk_alloc_scan_tb: %0d totals checked", checked);
    if (checked == 0 || checked != fed) fail($sformatf("%0d of %0d totals checked", checked, fed));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "+test= is required");
    if (!$value$plusargs("build_dir=%s", build_dir)) $fatal(1, "+build_dir= is required");
    $display("msk_alloc_scan_tb: test %s, %0d cores on %0d rails, %0d events", test_name,
             NUM_CORES, NUM_RAILS, NUM_EVENTS);
    case (test_name)
      "scan":  run_scan();
      "recip": run_recip();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Global watchdog
  initial begin
    #(20_000_000);
    $display("TEST FAILED: simulation time watchdog");
    $finish;
  end

endmodule
