// Allocator share step testbench

module msk_alloc_share_tb #(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
);
  import msk_pkg::*;

  localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS);
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W;
  localparam int unsigned PKG_SUM_W = POWER_W + CORE_W;
  localparam int unsigned CORE_FIELDS = 24;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned ENTRY_WORDS = ($bits(demand_entry_t) + 31) / 32;
  localparam int unsigned MAX_CYCLES = 400000;

  // Cycles from capture to out_valid, as the allocator chapter states them
  localparam int unsigned LATENCY = 10;

  logic clk;
  logic rst_n;
  logic capture;
  policy_e policy;
  logic [POL_COUNT_W-1:0] count;
  logic [NUM_CORES-1:0] active;
  level_t ceiling[NUM_CORES];
  level_t bank_ceiling[NUM_CORES];
  logic [PKG_SUM_W-1:0] floor_total;
  logic [RAIL_SUM_W-1:0] floor_rail[NUM_RAILS];
  power_t floor_price[NUM_CORES];
  budget_t grant;
  budget_t rail_budget[NUM_RAILS];
  power_t thermal[NUM_CORES];
  demand_entry_t bank[NUM_CORES];
  key_t demand_total;
  key_t hold_total;
  power_t cheap_raise;
  logic [RAIL_SUM_W-1:0] rail_hold[NUM_RAILS];
  logic [DEMAND_RECIP_W-1:0] demand_recip;
  logic [DEMAND_SHIFT_W-1:0] demand_shift;
  logic out_valid;
  power_t core_budget[NUM_CORES];
  limit_e binding[NUM_CORES];
  logic pkg_floored;
  logic present_shares;
  logic [NUM_RAILS-1:0] rail_floored;
  logic [NUM_CORES-1:0] thermal_floored;

  // Keep every ceiling where the bank priced it, so no core takes the water level
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      ceiling[c] = '0;
      bank_ceiling[c] = '0;
    end
  end

  msk_alloc_share #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .capture(capture),
      .policy(policy),
      .count(count),
      .active(active),
      .ceiling(ceiling),
      .bank_ceiling(bank_ceiling),
      .floor_total(floor_total),
      .floor_rail(floor_rail),
      .floor_price(floor_price),
      .grant(grant),
      .rail_budget(rail_budget),
      .thermal(thermal),
      .bank(bank),
      .demand_total(demand_total),
      .hold_total(hold_total),
      .cheap_raise(cheap_raise),
      .rail_hold(rail_hold),
      .demand_recip(demand_recip),
      .demand_shift(demand_shift),
      .out_valid(out_valid),
      .core_budget(core_budget),
      .binding(binding),
      .present_shares(present_shares),
      .pkg_floored(pkg_floored),
      .rail_floored(rail_floored),
      .thermal_floored(thermal_floored)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Cycle watchdog
  int unsigned cycles;

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > MAX_CYCLES) begin
        $display("TEST FAILED: cycle watchdog expired after %0d cycles", MAX_CYCLES);
        $finish;
      end
    end
  end

  // Case read from the vector file
  typedef struct {
    policy_e policy;
    logic [POL_COUNT_W-1:0] count;
    budget_t grant;
    logic [PKG_SUM_W-1:0] floor_total;
    key_t demand_total;
    key_t hold_total;
    power_t cheap_raise;
    logic [RAIL_SUM_W-1:0] rail_hold[NUM_RAILS];
    logic [DEMAND_RECIP_W-1:0] demand_recip;
    logic [DEMAND_SHIFT_W-1:0] demand_shift;
    logic [NUM_CORES-1:0] active;
    power_t floor_price[NUM_CORES];
    power_t thermal[NUM_CORES];
    demand_entry_t bank[NUM_CORES];
    budget_t rail_budget[NUM_RAILS];
    logic [RAIL_SUM_W-1:0] floor_rail[NUM_RAILS];
    power_t budget[NUM_CORES];
    limit_e binding[NUM_CORES];
    logic pkg_floored;
    logic present_shares;
    logic [NUM_RAILS-1:0] rail_floored;
    logic [NUM_CORES-1:0] thermal_floored;
  } case_t;

  int vector_fd;
  int errors = 0;
  int reports = 0;
  int checked = 0;
  int published = 0;
  int policy_seen[8];

  function automatic longint unsigned read_hex(string what);
    longint unsigned value;
    if ($fscanf(vector_fd, "%h", value) != 1) $fatal(1, "vector file ends inside %s", what);
    return value;
  endfunction

  task automatic read_case(output case_t item);
    longint unsigned field[CORE_FIELDS];
    item.policy = policy_e'(read_hex("the header"));
    item.count = POL_COUNT_W'(read_hex("the header"));
    item.grant = BUDGET_W'(read_hex("the header"));
    item.floor_total = PKG_SUM_W'(read_hex("the header"));
    item.demand_total = KEY_W'(read_hex("the header"));
    item.hold_total = KEY_W'(read_hex("the header"));
    item.demand_recip = DEMAND_RECIP_W'(read_hex("the header"));
    item.demand_shift = DEMAND_SHIFT_W'(read_hex("the header"));
    item.pkg_floored = 1'(read_hex("the header"));
    item.cheap_raise = POWER_W'(read_hex("the header"));
    item.present_shares = 1'(read_hex("the header"));
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int i = 0; i < CORE_FIELDS; i++) field[i] = read_hex("a core line");
      item.active[c] = 1'(field[0]);
      item.floor_price[c] = POWER_W'(field[1]);
      item.thermal[c] = POWER_W'(field[2]);
      item.bank[c].demand = POWER_W'(field[3]);
      item.bank[c].hold = POWER_W'(field[4]);
      item.bank[c].raise = POWER_W'(field[5]);
      item.bank[c].saving = POWER_W'(field[6]);
      item.bank[c].class_id = CLASS_W'(field[7]);
      item.bank[c].equal_key = KEY_W'(field[8]);
      item.bank[c].priority_key = KEY_W'(field[9]);
      item.bank[c].rail_key = KEY_W'(field[10]);
      item.bank[c].power_key = KEY_W'(field[11]);
      item.bank[c].gradient_key = KEY_W'(field[12]);
      item.bank[c].power_cut_key = KEY_W'(field[13]);
      item.bank[c].gradient_cut_key = KEY_W'(field[14]);
      item.bank[c].power_rank = RANK_W'(field[15]);
      item.bank[c].power_cut_rank = RANK_W'(field[16]);
      item.bank[c].gradient_rank = RANK_W'(field[17]);
      item.bank[c].gradient_cut_rank = RANK_W'(field[18]);
      item.bank[c].can_raise = 1'(field[19]);
      item.bank[c].can_cut = 1'(field[20]);
      item.budget[c] = POWER_W'(field[21]);
      item.binding[c] = limit_e'(field[22]);
      item.thermal_floored[c] = 1'(field[23]);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      item.rail_budget[r]  = BUDGET_W'(read_hex("a rail line"));
      item.floor_rail[r]   = RAIL_SUM_W'(read_hex("a rail line"));
      item.rail_floored[r] = 1'(read_hex("a rail line"));
      item.rail_hold[r]    = RAIL_SUM_W'(read_hex("a rail line"));
    end
  endtask

  // Drive a case onto the ports
  task automatic apply_case(input case_t item);
    policy = item.policy;
    count = item.count;
    active = item.active;
    floor_total = item.floor_total;
    floor_rail = item.floor_rail;
    floor_price = item.floor_price;
    grant = item.grant;
    rail_budget = item.rail_budget;
    thermal = item.thermal;
    bank = item.bank;
    demand_total = item.demand_total;
    hold_total = item.hold_total;
    cheap_raise = item.cheap_raise;
    rail_hold = item.rail_hold;
    demand_recip = item.demand_recip;
    demand_shift = item.demand_shift;
  endtask

  // Random values on the inputs that count only in the capture cycle
  task automatic scramble_capture_inputs();
    for (int c = 0; c < NUM_CORES; c++) active[c] = 1'($urandom());
    floor_total = PKG_SUM_W'($urandom());
    grant = BUDGET_W'($urandom());
    for (int r = 0; r < NUM_RAILS; r++) begin
      floor_rail[r]  = RAIL_SUM_W'($urandom());
      rail_budget[r] = BUDGET_W'($urandom());
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      floor_price[c] = POWER_W'($urandom());
      thermal[c] = POWER_W'($urandom());
    end
  endtask

  // Random values on every input, allowed between out_valid and the next capture
  task automatic scramble_all();
    scramble_capture_inputs();
    policy = policy_e'($urandom_range(0, 5));
    count = POL_COUNT_W'($urandom());
    demand_total = KEY_W'($urandom());
    hold_total = KEY_W'($urandom());
    cheap_raise = POWER_W'($urandom());
    for (int r = 0; r < NUM_RAILS; r++) rail_hold[r] = RAIL_SUM_W'($urandom());
    demand_recip = DEMAND_RECIP_W'($urandom());
    demand_shift = DEMAND_SHIFT_W'($urandom());
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [ENTRY_WORDS*32-1:0] noise;
      for (int w = 0; w < ENTRY_WORDS; w++) noise[w*32+:32] = $urandom();
      bank[c] = demand_entry_t'(noise[$bits(demand_entry_t)-1:0]);
    end
  endtask

  function automatic void fail(string text);
    errors++;
    if (reports < MAX_REPORTS) $display("[%0d] error: %s", cycles, text);
    reports++;
  endfunction

  // Compare the outputs with a case's expected values
  function automatic void check_outputs(input case_t item, string when);
    checked++;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_budget[c] !== item.budget[c] || binding[c] !== item.binding[c]) begin
        fail($sformatf(
             "%s: core %0d budget %h binding %0d, expected %h binding %0d",
             when,
             c,
             core_budget[c],
             binding[c],
             item.budget[c],
             item.binding[c]
             ));
      end
    end
    if (thermal_floored !== item.thermal_floored) begin
      fail($sformatf(
           "%s: thermal_floored %h, expected %h", when, thermal_floored, item.thermal_floored));
    end
    if (rail_floored !== item.rail_floored) begin
      fail($sformatf("%s: rail_floored %h, expected %h", when, rail_floored, item.rail_floored));
    end
    if (present_shares !== item.present_shares) begin
      fail($sformatf("%s: present_shares %b, expected %b", when, present_shares,
                     item.present_shares));
    end
    if (pkg_floored !== item.pkg_floored) begin
      fail($sformatf("%s: pkg_floored %b, expected %b", when, pkg_floored, item.pkg_floored));
    end
  endfunction

  case_t current;
  case_t previous;
  logic  have_previous = 1'b0;

  // Idle cycles between results: no strobe, results held, inputs free
  task automatic idle(int unsigned length);
    repeat (length) begin
      @(posedge clk);
      #1;
      capture = 1'b0;
      scramble_all();
      @(negedge clk);
      if (out_valid) fail("out_valid without a capture");
      if (have_previous) check_outputs(previous, "held");
    end
  endtask

  // One capture, checked on every cycle up to its result; reset_at > 0 resets in that cycle
  task automatic run_case(input case_t item, int unsigned reset_at);
    @(posedge clk);
    #1;
    apply_case(item);
    capture = 1'b1;
    for (int unsigned k = 1; k <= LATENCY; k++) begin
      @(posedge clk);
      #1;
      capture = 1'b0;
      if (k == 1) scramble_capture_inputs();
      if (k == reset_at) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        have_previous = 1'b0;
        @(negedge clk);
        if (pkg_floored !== 1'b0 || rail_floored !== '0 || thermal_floored !== '0) begin
          fail("floored flags not cleared by reset");
        end
        idle(LATENCY + 2);
        return;
      end
      @(negedge clk);
      if (k < LATENCY) begin
        if (out_valid) fail($sformatf("out_valid %0d cycles after capture", k));
        if (have_previous) check_outputs(previous, "held during a run");
      end else if (!out_valid) begin
        fail($sformatf("no out_valid %0d cycles after capture", LATENCY));
      end else begin
        check_outputs(item, "published");
        published++;
        policy_seen[item.policy]++;
        previous = item;
        have_previous = 1'b1;
      end
    end
  endtask

  initial begin
    string build_dir;
    string test_name;
    string build_name;
    int cases;
    int reset_cases;
    rst_n   = 1'b0;
    capture = 1'b0;
    scramble_all();
    if (!$value$plusargs("build_dir=%s", build_dir)) $fatal(1, "+build_dir= is required");
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    build_name = (NUM_CORES == 64) ? "large" : "small";
    vector_fd  = $fopen({build_dir, "/alloc_share/", build_name, ".vec"}, "r");
    if (vector_fd == 0) $fatal(1, "cannot open %s/alloc_share/%s.vec", build_dir, build_name);
    if ($fscanf(vector_fd, "%h", cases) != 1 || cases == 0) $fatal(1, "vector file has no cases");
    $display("msk_alloc_share_tb: %0d cores, %0d rails, test %s, %0d cases", NUM_CORES, NUM_RAILS,
             test_name, cases);

    // Reset
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    if (out_valid) fail("out_valid after reset");
    if (pkg_floored !== 1'b0 || rail_floored !== '0 || thermal_floored !== '0) begin
      fail("floored flags not cleared by reset");
    end

    // Cases, with a reset inside every tenth run in the reset test
    reset_cases = 0;
    for (int i = 0; i < cases; i++) begin
      read_case(current);
      idle($urandom_range(0, 3));
      if (test_name == "reset" && i % 10 == 5) begin
        run_case(current, $urandom_range(1, LATENCY - 1));
        reset_cases++;
      end else begin
        run_case(current, 0);
      end
      if ((i + 1) % 100 == 0) $display("[%0d] %0d cases run, %0d errors", cycles, i + 1, errors);
    end
    idle(LATENCY + 2);
    $fclose(vector_fd);

    $display("msk_alloc_share_tb: %0d results published, %0d checks, %0d runs reset", published,
             checked, reset_cases);
    for (int p = 0; p < 6; p++) $display("  policy %0d: %0d results", p, policy_seen[p]);
    if (published == 0) fail("no result was published");
    if (test_name == "reset" && reset_cases == 0) fail("no run was reset");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
