// Register block status and interrupts

module msk_regs_status
  import msk_pkg::*;
  import msk_regmap_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned NUM_EVENTS = 16,
    parameter int unsigned WORD_W = APB_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,

    // Setup-cycle lookup
    input logic [WORD_W-1:0] lookup_word,
    output logic lookup_hit,
    output logic lookup_writable,
    output logic [APB_DATA_W-1:0] lookup_rdata,

    // Write commit
    input logic write_valid,
    input logic [WORD_W-1:0] write_word,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,

    // Hardware sources
    input logic window_close,
    input logic loop_refused,
    input pkg_power_t pkg_power,
    input logic critical,
    msk_status_if.regs status,
    msk_budget_if.monitor budget,

    output logic irq,
    msk_cfg_if.regs cfg
);

  localparam int unsigned CORE_WORDS = (NUM_CORES + 31) / 32;
  localparam int unsigned CORE_BITS = MAX_CORES;
  localparam int unsigned CORE_WORD_INDEX_W = 1;
  localparam int unsigned IRQ_W = 14;
  localparam int unsigned STRAY_LSB = 8;
  localparam int unsigned RAIL_INDEX_W = $clog2(MAX_RAILS);

  localparam logic [WORD_W-1:0] W_ID = WORD_W'(ADDR_ID >> 2);
  localparam logic [WORD_W-1:0] W_BUILD = WORD_W'(ADDR_BUILD >> 2);
  localparam logic [WORD_W-1:0] W_WINDOW_COUNT = WORD_W'(ADDR_WINDOW_COUNT >> 2);
  localparam logic [WORD_W-1:0] W_PERIOD_COUNT = WORD_W'(ADDR_PERIOD_COUNT >> 2);
  localparam logic [WORD_W-1:0] W_PKG_POWER = WORD_W'(ADDR_PKG_POWER >> 2);
  localparam logic [WORD_W-1:0] W_PKG_GRANT = WORD_W'(ADDR_PKG_GRANT >> 2);
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = WORD_W'(ADDR_IRQ_STATUS >> 2);
  localparam logic [WORD_W-1:0] W_IRQ_ENABLE = WORD_W'(ADDR_IRQ_ENABLE >> 2);
  localparam logic [WORD_W-1:0] W_RAIL_FLOORED = WORD_W'(ADDR_RAIL_FLOORED >> 2);
  localparam logic [WORD_W-1:0] W_VREG_FAULT = WORD_W'(ADDR_VREG_FAULT >> 2);
  localparam logic [WORD_W-1:0] W_TRIP = WORD_W'(ADDR_TRIP >> 2);
  localparam logic [WORD_W-1:0] W_THERM_FLOORED = WORD_W'(ADDR_THERM_FLOORED >> 2);
  localparam logic [WORD_W-1:0] W_CLK_TIMEOUT = WORD_W'(ADDR_CLK_TIMEOUT >> 2);
  localparam logic [WORD_W-1:0] W_CLK_STRAY = WORD_W'(ADDR_CLK_STRAY >> 2);
  localparam logic [WORD_W-1:0] W_RM_OVERFLOW = WORD_W'(ADDR_RM_OVERFLOW >> 2);
  localparam logic [WORD_W-1:0] W_DROOP_STATUS = WORD_W'(ADDR_DROOP_STATUS >> 2);
  localparam logic [WORD_W-1:0] W_IDLE_FAULT = WORD_W'(ADDR_IDLE_FAULT >> 2);
  localparam logic [WORD_W-1:0] W_CAP_PKG_DELTA = WORD_W'(ADDR_CAP_PKG_DELTA >> 2);
  localparam logic [WORD_W-1:0] W_CAP_RAIL_DELTA = WORD_W'(ADDR_CAP_RAIL_DELTA >> 2);
  localparam logic [WORD_W-1:0] W_CAP_PKG_TRIM = WORD_W'(ADDR_CAP_PKG_TRIM >> 2);

  typedef enum int unsigned {
    IRQ_TRIP = 0,
    IRQ_CRITICAL = 1,
    IRQ_EXT_HOT = 2,
    IRQ_PKG_FLOORED = 3,
    IRQ_RAIL_FLOORED = 4,
    IRQ_THERM_FLOORED = 5,
    IRQ_VREG_TIMEOUT = 6,
    IRQ_VREG_STRAY = 7,
    IRQ_CLK_TIMEOUT = 8,
    IRQ_CLK_STRAY = 9,
    IRQ_RM_OVERFLOW = 10,
    IRQ_DROOP = 11,
    IRQ_IDLE_FAULT = 12,
    IRQ_LOOP_REFUSED = 13
  } irq_bit_e;

  // Sticky status
  logic critical_q;
  logic ext_hot_q;
  logic loop_refused_q;
  logic pkg_floored_q;
  logic [NUM_RAILS-1:0] rail_floored_q;
  logic [NUM_CORES-1:0] trip_q;
  logic [NUM_CORES-1:0] therm_floored_q;
  logic [NUM_RAILS-1:0] rm_overflow_q;
  logic [NUM_CORES-1:0] droop_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic irq_q;
  logic [31:0] window_count_q;
  logic [31:0] period_count_q;

  // Predictor terms of the last capping result
  logic signed [PKG_POWER_W:0] pkg_delta_q;
  logic signed [RAIL_CURRENT_W:0] rail_delta_q[MAX_RAILS];

  // Per-core vectors padded to whole words
  logic [CORE_BITS-1:0] trip_words;
  logic [CORE_BITS-1:0] therm_floored_words;
  logic [CORE_BITS-1:0] clk_timeout_words;
  logic [CORE_BITS-1:0] clk_stray_words;
  logic [CORE_BITS-1:0] droop_words;
  logic [CORE_BITS-1:0] idle_fault_words;

  always_comb begin
    trip_words = '0;
    therm_floored_words = '0;
    clk_timeout_words = '0;
    clk_stray_words = '0;
    droop_words = '0;
    idle_fault_words = '0;
    trip_words[NUM_CORES-1:0] = trip_q;
    therm_floored_words[NUM_CORES-1:0] = therm_floored_q;
    clk_timeout_words[NUM_CORES-1:0] = status.clk_timeout;
    clk_stray_words[NUM_CORES-1:0] = status.clk_stray;
    droop_words[NUM_CORES-1:0] = droop_q;
    idle_fault_words[NUM_CORES-1:0] = status.idle_fault;
  end

  logic [IRQ_W-1:0] irq_status;

  always_comb begin
    irq_status = '0;
    irq_status[IRQ_TRIP] = |trip_q;
    irq_status[IRQ_CRITICAL] = critical_q;
    irq_status[IRQ_EXT_HOT] = ext_hot_q;
    irq_status[IRQ_PKG_FLOORED] = pkg_floored_q;
    irq_status[IRQ_RAIL_FLOORED] = |rail_floored_q;
    irq_status[IRQ_THERM_FLOORED] = |therm_floored_q;
    irq_status[IRQ_VREG_TIMEOUT] = |status.vreg_timeout;
    irq_status[IRQ_VREG_STRAY] = |status.vreg_stray;
    irq_status[IRQ_CLK_TIMEOUT] = |status.clk_timeout;
    irq_status[IRQ_CLK_STRAY] = |status.clk_stray;
    irq_status[IRQ_RM_OVERFLOW] = |rm_overflow_q;
    irq_status[IRQ_DROOP] = |droop_q;
    irq_status[IRQ_IDLE_FAULT] = |status.idle_fault;
    irq_status[IRQ_LOOP_REFUSED] = loop_refused_q;
  end

  // Decode per-core words, whose bases are aligned to two words
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic core_array(input logic [WORD_W-1:0] word, input logic [WORD_W-1:0] base);
    return (word[WORD_W-1:CORE_WORD_INDEX_W] == base[WORD_W-1:CORE_WORD_INDEX_W]) &&
        (32'(word[CORE_WORD_INDEX_W-1:0]) < CORE_WORDS);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Decode the per-rail words, whose base is aligned to eight words
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic rail_array(input logic [WORD_W-1:0] word);
    return (word[WORD_W-1:RAIL_INDEX_W] == W_CAP_RAIL_DELTA[WORD_W-1:RAIL_INDEX_W]) &&
        (32'(word[RAIL_INDEX_W-1:0]) < NUM_RAILS);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [CORE_WORD_INDEX_W-1:0] lookup_index;
  logic [RAIL_INDEX_W-1:0] lookup_rail;
  logic [APB_DATA_W-1:0] build_image;

  assign lookup_index = lookup_word[CORE_WORD_INDEX_W-1:0];
  assign lookup_rail  = lookup_word[RAIL_INDEX_W-1:0];
  assign build_image  = {8'(NUM_LEVELS), 8'(NUM_EVENTS), 8'(NUM_RAILS), 8'(NUM_CORES)};

  // Read in the setup cycle
  // Every word is decoded on its own and the hits are ORed, because the
  // decodes never overlap and a priority chain is too slow for the port.
  always_comb begin
    lookup_hit = 1'b0;
    lookup_writable = 1'b0;
    lookup_rdata = '0;

    // Read-only words
    if (lookup_word == W_ID) begin
      lookup_hit = 1'b1;
      lookup_rdata |= {ID_MAGIC, ID_VERSION};
    end
    if (lookup_word == W_BUILD) begin
      lookup_hit = 1'b1;
      lookup_rdata |= build_image;
    end
    if (lookup_word == W_WINDOW_COUNT) begin
      lookup_hit = 1'b1;
      lookup_rdata |= window_count_q;
    end
    if (lookup_word == W_PERIOD_COUNT) begin
      lookup_hit = 1'b1;
      lookup_rdata |= period_count_q;
    end
    if (lookup_word == W_PKG_POWER) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(pkg_power);
    end
    if (lookup_word == W_PKG_GRANT) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(budget.pkg_grant);
    end
    if (lookup_word == W_CAP_PKG_DELTA) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(pkg_delta_q);
    end
    if (lookup_word == W_CAP_PKG_TRIM) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(budget.pkg_trim);
    end
    if (rail_array(lookup_word)) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(rail_delta_q[lookup_rail]);
    end

    // Writable words
    if (lookup_word == W_IRQ_STATUS) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= APB_DATA_W'(irq_status);
    end
    if (lookup_word == W_IRQ_ENABLE) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= APB_DATA_W'(irq_enable_q);
    end
    if (lookup_word == W_RAIL_FLOORED) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= APB_DATA_W'(rail_floored_q);
    end
    if (lookup_word == W_RM_OVERFLOW) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= APB_DATA_W'(rm_overflow_q);
    end
    if (lookup_word == W_VREG_FAULT) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata[NUM_RAILS-1:0] |= status.vreg_timeout;
      lookup_rdata[STRAY_LSB+:NUM_RAILS] |= status.vreg_stray;
    end

    // Per-core words
    if (core_array(lookup_word, W_TRIP)) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= trip_words[{lookup_index, 5'd0}+:32];
    end
    if (core_array(lookup_word, W_THERM_FLOORED)) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= therm_floored_words[{lookup_index, 5'd0}+:32];
    end
    if (core_array(lookup_word, W_CLK_TIMEOUT)) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= clk_timeout_words[{lookup_index, 5'd0}+:32];
    end
    if (core_array(lookup_word, W_CLK_STRAY)) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= clk_stray_words[{lookup_index, 5'd0}+:32];
    end
    if (core_array(lookup_word, W_DROOP_STATUS)) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= droop_words[{lookup_index, 5'd0}+:32];
    end
    if (core_array(lookup_word, W_IDLE_FAULT)) begin
      lookup_hit = 1'b1;
      lookup_writable = 1'b1;
      lookup_rdata |= idle_fault_words[{lookup_index, 5'd0}+:32];
    end
  end

  // Bits written with 1, padding bits of the small build stay unused
  logic [APB_DATA_W-1:0] ones;
  logic [CORE_WORD_INDEX_W-1:0] write_index;
  // verilator lint_off UNUSEDSIGNAL
  logic [CORE_BITS-1:0] core_ones;
  // verilator lint_on UNUSEDSIGNAL

  assign ones = write_valid ? (write_data & write_mask) : '0;
  assign write_index = write_word[CORE_WORD_INDEX_W-1:0];

  always_comb begin
    core_ones = '0;
    core_ones[{write_index, 5'd0}+:32] = ones;
  end

  logic irq_clear;
  logic rail_clear;
  logic trip_clear;
  logic therm_clear;
  logic vreg_clear;
  logic clk_timeout_clear;
  logic clk_stray_clear;
  logic rm_overflow_clear;
  logic droop_clear;
  logic idle_fault_clear;

  assign irq_clear = write_word == W_IRQ_STATUS;
  assign rail_clear = write_word == W_RAIL_FLOORED;
  assign trip_clear = core_array(write_word, W_TRIP);
  assign therm_clear = core_array(write_word, W_THERM_FLOORED);
  assign vreg_clear = write_word == W_VREG_FAULT;
  assign clk_timeout_clear = core_array(write_word, W_CLK_TIMEOUT);
  assign clk_stray_clear = core_array(write_word, W_CLK_STRAY);
  assign rm_overflow_clear = write_word == W_RM_OVERFLOW;
  assign droop_clear = core_array(write_word, W_DROOP_STATUS);
  assign idle_fault_clear = core_array(write_word, W_IDLE_FAULT);

  // Update sticky bits, a hardware set wins over a clear
  // A reset of the block alone keeps the thermal manager's critical latch, and loads CRITICAL from
  // it, because critical_set does not pulse again for that shutdown.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      critical_q <= warm_rst && critical;
      ext_hot_q <= 1'b0;
      loop_refused_q <= 1'b0;
      pkg_floored_q <= 1'b0;
      rail_floored_q <= '0;
      trip_q <= '0;
      therm_floored_q <= '0;
      rm_overflow_q <= '0;
      droop_q <= '0;
      irq_enable_q <= IRQ_W'(RESET_IRQ_ENABLE);
      irq_q <= 1'b0;
      window_count_q <= '0;
      period_count_q <= '0;
    end else begin
      critical_q <= (critical_q && !(irq_clear && ones[IRQ_CRITICAL])) || status.critical_set;
      ext_hot_q <= (ext_hot_q && !(irq_clear && ones[IRQ_EXT_HOT])) || status.ext_hot_set;
      loop_refused_q <= (loop_refused_q && !(irq_clear && ones[IRQ_LOOP_REFUSED])) || loop_refused;
      pkg_floored_q <= (pkg_floored_q && !(irq_clear && ones[IRQ_PKG_FLOORED])) ||
          budget.pkg_floored;
      rail_floored_q <= (rail_floored_q & ~(rail_clear ? ones[NUM_RAILS-1:0] : '0)) |
          budget.rail_floored;
      trip_q <= (trip_q & ~(trip_clear ? core_ones[NUM_CORES-1:0] : '0)) | status.trip_set;
      therm_floored_q <= (therm_floored_q & ~(therm_clear ? core_ones[NUM_CORES-1:0] : '0)) |
          budget.thermal_floored;
      rm_overflow_q <= (rm_overflow_q & ~(rm_overflow_clear ? ones[NUM_RAILS-1:0] : '0)) |
          status.rm_overflow_set;
      droop_q <= (droop_q & ~(droop_clear ? core_ones[NUM_CORES-1:0] : '0)) | status.droop_set;
      if (write_valid && (write_word == W_IRQ_ENABLE)) begin
        irq_enable_q <= (irq_enable_q & ~write_mask[IRQ_W-1:0]) |
            (write_data[IRQ_W-1:0] & write_mask[IRQ_W-1:0]);
      end
      irq_q <= |(irq_status & irq_enable_q);
      window_count_q <= window_count_q + 32'(window_close);
      period_count_q <= period_count_q + 32'(status.period_tick);
    end
  end

  // Capture the predictor terms with the capping result, so that they match the grant read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkg_delta_q <= '0;
      for (int r = 0; r < MAX_RAILS; r++) rail_delta_q[r] <= '0;
    end else if (budget.valid) begin
      pkg_delta_q <= budget.pkg_used_delta;
      for (int r = 0; r < NUM_RAILS; r++) rail_delta_q[r] <= budget.rail_used_delta[r];
    end
  end

  // Pulse the fault clears of the sequencer and the idle-state unit
  assign cfg.vreg_fault_clr = vreg_clear ? (ones[NUM_RAILS-1:0] | ones[STRAY_LSB+:NUM_RAILS]) : '0;
  assign cfg.clk_fault_clr = (clk_timeout_clear || clk_stray_clear) ? core_ones[NUM_CORES-1:0] : '0;
  assign cfg.idle_fault_clr = idle_fault_clear ? core_ones[NUM_CORES-1:0] : '0;

  assign irq = irq_q && rst_n;

endmodule
