// Register block configuration registers

module msk_regs_config
  import msk_pkg::*;
  import msk_regmap_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned WORD_W = APB_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,

    // Setup-cycle lookup
    input logic [WORD_W-1:0] lookup_word,
    // Only the CTRL fields are checked before a write
    // verilator lint_off UNUSEDSIGNAL
    input logic [APB_DATA_W-1:0] lookup_wdata,
    // verilator lint_on UNUSEDSIGNAL
    input logic [APB_DATA_W-1:0] lookup_mask,
    output logic lookup_hit,
    output logic lookup_readonly,
    output logic lookup_refused,
    output logic lookup_loop_refused,
    output logic [APB_DATA_W-1:0] lookup_rdata,

    // Write commit
    input logic write_valid,
    input logic [WORD_W-1:0] write_word,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,

    input logic init_done,

    msk_cfg_if.regs cfg
);

  localparam int unsigned LIMIT_WORDS = NUM_CORES / 4;
  localparam int unsigned CLASS_WORDS = (NUM_CORES + 7) / 8;
  localparam int unsigned RAIL_INDEX_W = $clog2(MAX_RAILS);
  localparam int unsigned LIMIT_INDEX_W = $clog2(MAX_CORES / 4);
  localparam int unsigned CLASS_INDEX_W = $clog2(MAX_CORES / 8);

  // Image arrays cover every index value, so a read never passes the end
  localparam int unsigned RAIL_SLOTS = 1 << RAIL_INDEX_W;
  localparam int unsigned LIMIT_SLOTS = 1 << LIMIT_INDEX_W;
  localparam int unsigned CLASS_SLOTS = 1 << CLASS_INDEX_W;

  // Word addresses
  localparam logic [WORD_W-1:0] W_CTRL = WORD_W'(ADDR_CTRL >> 2);
  localparam logic [WORD_W-1:0] W_STATUS = WORD_W'(ADDR_STATUS >> 2);
  localparam logic [WORD_W-1:0] W_THERM_FILTER = WORD_W'(ADDR_THERM_FILTER >> 2);
  localparam logic [WORD_W-1:0] W_THERM_TRIP = WORD_W'(ADDR_THERM_TRIP >> 2);
  localparam logic [WORD_W-1:0] W_THERM_CRIT = WORD_W'(ADDR_THERM_CRIT >> 2);
  localparam logic [WORD_W-1:0] W_THERM_HOT = WORD_W'(ADDR_THERM_HOT >> 2);
  localparam logic [WORD_W-1:0] W_CAP_PKG_LIMIT = WORD_W'(ADDR_CAP_PKG_LIMIT >> 2);
  localparam logic [WORD_W-1:0] W_CAP_THERM_LIMIT = WORD_W'(ADDR_CAP_THERM_LIMIT >> 2);
  localparam logic [WORD_W-1:0] W_CAP_PKG_GAIN = WORD_W'(ADDR_CAP_PKG_GAIN >> 2);
  localparam logic [WORD_W-1:0] W_CAP_RAIL_GAIN = WORD_W'(ADDR_CAP_RAIL_GAIN >> 2);
  localparam logic [WORD_W-1:0] W_CAP_THERM_GAIN = WORD_W'(ADDR_CAP_THERM_GAIN >> 2);
  localparam logic [WORD_W-1:0] W_CAP_PKG_MAX = WORD_W'(ADDR_CAP_PKG_MAX >> 2);
  localparam logic [WORD_W-1:0] W_CAP_RAIL_MAX = WORD_W'(ADDR_CAP_RAIL_MAX >> 2);
  localparam logic [WORD_W-1:0] W_CAP_CORE_MAX = WORD_W'(ADDR_CAP_CORE_MAX >> 2);
  localparam logic [WORD_W-1:0] W_CAP_RAIL_LIMIT = WORD_W'(ADDR_CAP_RAIL_LIMIT >> 2);
  localparam logic [WORD_W-1:0] W_ALLOC_WAKE = WORD_W'(ADDR_ALLOC_WAKE_ACTIVITY >> 2);
  localparam logic [WORD_W-1:0] W_ALLOC_MIN = WORD_W'(ADDR_ALLOC_MIN_ACTIVITY >> 2);
  localparam logic [WORD_W-1:0] W_SEQ_SLEW = WORD_W'(ADDR_SEQ_SLEW >> 2);
  localparam logic [WORD_W-1:0] W_SEQ_SETTLE = WORD_W'(ADDR_SEQ_SETTLE >> 2);
  localparam logic [WORD_W-1:0] W_SEQ_VREG_TIMEOUT = WORD_W'(ADDR_SEQ_VREG_TIMEOUT >> 2);
  localparam logic [WORD_W-1:0] W_SEQ_CLK_TIMEOUT = WORD_W'(ADDR_SEQ_CLK_TIMEOUT >> 2);
  localparam logic [WORD_W-1:0] W_SEQ_SW_LIMIT = WORD_W'(ADDR_SEQ_SW_LIMIT >> 2);
  localparam logic [WORD_W-1:0] W_OP_POINT = WORD_W'(ADDR_OP_POINT >> 2);
  localparam logic [WORD_W-1:0] W_POL_COUNT = WORD_W'(ADDR_POL_COUNT >> 2);
  localparam logic [WORD_W-1:0] W_POL_HYBRID = WORD_W'(ADDR_POL_HYBRID >> 2);
  localparam logic [WORD_W-1:0] W_POL_CLASS = WORD_W'(ADDR_POL_CLASS >> 2);

  // CTRL fields
  localparam int unsigned POLICY_LSB = 4;
  localparam int unsigned INIT_LEVEL_LSB = 8;

  // Control
  logic loop_en_q;
  logic loop_started_q;
  policy_e policy_q;
  level_t init_level_q;

  // Thermal manager
  logic [FILT_SHIFT_W-1:0] filt_shift_q;
  temp_t trip_limit_q;
  level_t trip_level_q;
  temp_t crit_limit_q;
  level_t hot_level_q;
  timer_t hot_hold_q;

  // Capping loop
  budget_t pkg_limit_q;
  temp_t therm_limit_q;
  gain_t [5:0] gain_q;
  budget_t pkg_max_q;
  budget_t rail_max_q;
  power_t core_max_q;
  rail_current_t [NUM_RAILS-1:0] rail_limit_q;

  // Allocator
  activity_t wake_activity_q;
  activity_t min_activity_q;

  // Sequencer
  slew_t slew_step_q;
  timer_t settle_q;
  timer_t vreg_timeout_q;
  timer_t clk_timeout_q;
  logic [LIMIT_WORDS-1:0][APB_DATA_W-1:0] sw_limit_q;
  clk_code_t [NUM_LEVELS-1:0] op_clk_code_q;
  vcode_t [NUM_LEVELS-1:0] op_vmin_q;

  // Allocation policies
  logic [POL_COUNT_W-1:0] pol_count_q;
  gain_t pol_gain_q;
  vrail_t pol_guard_q;
  logic [CLASS_WORDS-1:0][APB_DATA_W-1:0] pol_class_q;

  // Op-point table validity, one flag per field and a compare per adjacent pair
  logic [NUM_LEVELS-1:0] op_clk_written_q;
  logic [NUM_LEVELS-1:0] op_vmin_written_q;
  logic [NUM_LEVELS-1:1] op_rising_q;
  logic op_table_ok;

  // Register images
  typedef struct packed {
    logic [APB_DATA_W-1:0] ctrl;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] therm_filter;
    logic [APB_DATA_W-1:0] therm_trip;
    logic [APB_DATA_W-1:0] therm_crit;
    logic [APB_DATA_W-1:0] therm_hot;
    logic [APB_DATA_W-1:0] cap_pkg_limit;
    logic [APB_DATA_W-1:0] cap_therm_limit;
    logic [APB_DATA_W-1:0] cap_pkg_gain;
    logic [APB_DATA_W-1:0] cap_rail_gain;
    logic [APB_DATA_W-1:0] cap_therm_gain;
    logic [APB_DATA_W-1:0] cap_pkg_max;
    logic [APB_DATA_W-1:0] cap_rail_max;
    logic [APB_DATA_W-1:0] cap_core_max;
    logic [APB_DATA_W-1:0] alloc_wake;
    logic [APB_DATA_W-1:0] alloc_min;
    logic [APB_DATA_W-1:0] seq_slew;
    logic [APB_DATA_W-1:0] seq_settle;
    logic [APB_DATA_W-1:0] seq_vreg_timeout;
    logic [APB_DATA_W-1:0] seq_clk_timeout;
    logic [APB_DATA_W-1:0] pol_count;
    logic [APB_DATA_W-1:0] pol_hybrid;
    logic [RAIL_SLOTS-1:0][APB_DATA_W-1:0] rail_limit;
    logic [LIMIT_SLOTS-1:0][APB_DATA_W-1:0] sw_limit;
    logic [NUM_LEVELS-1:0][APB_DATA_W-1:0] op_point;
    logic [CLASS_SLOTS-1:0][APB_DATA_W-1:0] pol_class;
  } images_t;

  images_t images;

  always_comb begin
    images.ctrl = APB_DATA_W'({init_level_q, 1'b0, policy_q, 3'b000, loop_en_q});
    images.status = APB_DATA_W'({op_table_ok, init_done, loop_started_q});
    images.therm_filter = APB_DATA_W'(filt_shift_q);
    images.therm_trip = APB_DATA_W'({trip_level_q, 6'b0, trip_limit_q});
    images.therm_crit = APB_DATA_W'(crit_limit_q);
    images.therm_hot = {hot_hold_q, 12'b0, hot_level_q};
    images.cap_pkg_limit = APB_DATA_W'(pkg_limit_q);
    images.cap_therm_limit = APB_DATA_W'(therm_limit_q);
    images.cap_pkg_gain = {gain_q[1], gain_q[0]};
    images.cap_rail_gain = {gain_q[3], gain_q[2]};
    images.cap_therm_gain = {gain_q[5], gain_q[4]};
    images.cap_pkg_max = APB_DATA_W'(pkg_max_q);
    images.cap_rail_max = APB_DATA_W'(rail_max_q);
    images.cap_core_max = APB_DATA_W'(core_max_q);
    images.alloc_wake = APB_DATA_W'(wake_activity_q);
    images.alloc_min = APB_DATA_W'(min_activity_q);
    images.seq_slew = APB_DATA_W'(slew_step_q);
    images.seq_settle = APB_DATA_W'(settle_q);
    images.seq_vreg_timeout = APB_DATA_W'(vreg_timeout_q);
    images.seq_clk_timeout = APB_DATA_W'(clk_timeout_q);
    images.pol_count = APB_DATA_W'(pol_count_q);
    images.pol_hybrid = {pol_guard_q, pol_gain_q};
    images.rail_limit = '0;
    for (int unsigned rail = 0; rail < NUM_RAILS; rail++) begin
      images.rail_limit[rail] = APB_DATA_W'(rail_limit_q[rail]);
    end
    images.sw_limit = '0;
    for (int unsigned limit = 0; limit < LIMIT_WORDS; limit++) begin
      images.sw_limit[limit] = sw_limit_q[limit];
    end
    for (int unsigned level = 0; level < NUM_LEVELS; level++) begin
      images.op_point[level] = APB_DATA_W'({op_vmin_q[level], op_clk_code_q[level]});
    end
    images.pol_class = '0;
    for (int unsigned word = 0; word < CLASS_WORDS; word++) begin
      images.pol_class[word] = pol_class_q[word];
    end
  end

  // Check the op-point table from its flags
  assign op_table_ok = (&op_clk_written_q) && (&op_vmin_written_q) && (&op_rising_q);

  // Decode arrays
  function automatic logic rail_array(input logic [WORD_W-1:0] word);
    return (word[WORD_W-1:RAIL_INDEX_W] == W_CAP_RAIL_LIMIT[WORD_W-1:RAIL_INDEX_W]) &&
        (32'(word[RAIL_INDEX_W-1:0]) < NUM_RAILS);
  endfunction

  function automatic logic limit_array(input logic [WORD_W-1:0] word);
    return (word[WORD_W-1:LIMIT_INDEX_W] == W_SEQ_SW_LIMIT[WORD_W-1:LIMIT_INDEX_W]) &&
        (32'(word[LIMIT_INDEX_W-1:0]) < LIMIT_WORDS);
  endfunction

  function automatic logic class_array(input logic [WORD_W-1:0] word);
    return (word[WORD_W-1:CLASS_INDEX_W] == W_POL_CLASS[WORD_W-1:CLASS_INDEX_W]) &&
        (32'(word[CLASS_INDEX_W-1:0]) < CLASS_WORDS);
  endfunction

  // The level bits select the entry and take no part in the decode
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic op_array(input logic [WORD_W-1:0] word);
    return word[WORD_W-1:LEVEL_W] == W_OP_POINT[WORD_W-1:LEVEL_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Read a register image by word address. The images come in as an argument
  // so that a continuous assignment of the result follows every register.
  // Every word is decoded on its own and the hits are ORed, because the
  // decodes never overlap and a priority chain is too slow for the port.
  function automatic logic [APB_DATA_W:0] image(input logic [WORD_W-1:0] word,
                                                input images_t state);
    logic [RAIL_INDEX_W-1:0] rail;
    logic [LIMIT_INDEX_W-1:0] limit;
    logic [CLASS_INDEX_W-1:0] class_word;
    level_t level;
    logic [APB_DATA_W:0] result;
    rail = word[RAIL_INDEX_W-1:0];
    limit = word[LIMIT_INDEX_W-1:0];
    class_word = word[CLASS_INDEX_W-1:0];
    level = word[LEVEL_W-1:0];
    result = '0;

    // Single words
    if (word == W_CTRL) result |= {1'b1, state.ctrl};
    if (word == W_STATUS) result |= {1'b1, state.status};
    if (word == W_THERM_FILTER) result |= {1'b1, state.therm_filter};
    if (word == W_THERM_TRIP) result |= {1'b1, state.therm_trip};
    if (word == W_THERM_CRIT) result |= {1'b1, state.therm_crit};
    if (word == W_THERM_HOT) result |= {1'b1, state.therm_hot};
    if (word == W_CAP_PKG_LIMIT) result |= {1'b1, state.cap_pkg_limit};
    if (word == W_CAP_THERM_LIMIT) result |= {1'b1, state.cap_therm_limit};
    if (word == W_CAP_PKG_GAIN) result |= {1'b1, state.cap_pkg_gain};
    if (word == W_CAP_RAIL_GAIN) result |= {1'b1, state.cap_rail_gain};
    if (word == W_CAP_THERM_GAIN) result |= {1'b1, state.cap_therm_gain};
    if (word == W_CAP_PKG_MAX) result |= {1'b1, state.cap_pkg_max};
    if (word == W_CAP_RAIL_MAX) result |= {1'b1, state.cap_rail_max};
    if (word == W_CAP_CORE_MAX) result |= {1'b1, state.cap_core_max};
    if (word == W_ALLOC_WAKE) result |= {1'b1, state.alloc_wake};
    if (word == W_ALLOC_MIN) result |= {1'b1, state.alloc_min};
    if (word == W_SEQ_SLEW) result |= {1'b1, state.seq_slew};
    if (word == W_SEQ_SETTLE) result |= {1'b1, state.seq_settle};
    if (word == W_SEQ_VREG_TIMEOUT) result |= {1'b1, state.seq_vreg_timeout};
    if (word == W_SEQ_CLK_TIMEOUT) result |= {1'b1, state.seq_clk_timeout};
    if (word == W_POL_COUNT) result |= {1'b1, state.pol_count};
    if (word == W_POL_HYBRID) result |= {1'b1, state.pol_hybrid};

    // Arrays
    if (rail_array(word)) result |= {1'b1, state.rail_limit[rail]};
    if (limit_array(word)) result |= {1'b1, state.sw_limit[limit]};
    if (op_array(word)) result |= {1'b1, state.op_point[level]};
    if (class_array(word)) result |= {1'b1, state.pol_class[class_word]};
    return result;
  endfunction

  assign {lookup_hit, lookup_rdata} = image(lookup_word, images);
  assign lookup_readonly = lookup_word == W_STATUS;

  // Refuse writes that break a lock or name a policy past the last one
  logic ctrl_lookup;
  logic policy_refused;
  logic enable_refused;
  logic init_refused;

  assign ctrl_lookup = lookup_word == W_CTRL;
  assign policy_refused = lookup_mask[0] && (lookup_wdata[POLICY_LSB+:3] > 3'(POLICY_HYBRID));
  assign enable_refused = lookup_mask[0] && lookup_wdata[0] && !op_table_ok;
  assign init_refused = loop_started_q && lookup_mask[INIT_LEVEL_LSB] &&
      (lookup_wdata[INIT_LEVEL_LSB+:LEVEL_W] != init_level_q);
  assign lookup_refused = (ctrl_lookup && (policy_refused || enable_refused || init_refused)) ||
      (op_array(
      lookup_word
  ) && loop_started_q);
  assign lookup_loop_refused = ctrl_lookup && enable_refused;

  // Merge the write into the image of its register, whose hit bit is not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic [APB_DATA_W:0] write_image;
  // verilator lint_on UNUSEDSIGNAL
  logic [APB_DATA_W-1:0] write_next;
  logic [RAIL_INDEX_W-1:0] write_rail;
  logic [LIMIT_INDEX_W-1:0] write_limit;
  logic [CLASS_INDEX_W-1:0] write_class;
  level_t write_level;

  assign write_image = image(write_word, images);
  assign write_next  = (write_image[APB_DATA_W-1:0] & ~write_mask) | (write_data & write_mask);
  assign write_rail  = write_word[RAIL_INDEX_W-1:0];
  assign write_limit = write_word[LIMIT_INDEX_W-1:0];
  assign write_class = write_word[CLASS_INDEX_W-1:0];
  assign write_level = write_word[LEVEL_W-1:0];

  // Merge an op-point write and compare it with both neighbours. The compare
  // vector is updated on the edge that writes the entry, so an enabling write
  // in the next transfer already sees the new table.
  logic op_write;
  clk_code_t op_next_clk_code;
  vcode_t op_next_vmin;
  level_t below_level;
  level_t above_level;
  logic rising_from_below;
  logic rising_to_above;

  assign op_write = write_valid && op_array(write_word);
  assign op_next_clk_code = write_mask[0] ? write_data[CLK_CODE_W-1:0] : op_clk_code_q[write_level];
  assign op_next_vmin = write_mask[CLK_CODE_W] ? write_data[CLK_CODE_W+:VCODE_W] :
      op_vmin_q[write_level];
  assign below_level = write_level - level_t'(1);
  assign above_level = write_level + level_t'(1);
  assign rising_from_below = (op_next_clk_code >= op_clk_code_q[below_level]) &&
      (op_next_vmin >= op_vmin_q[below_level]);
  assign rising_to_above = (op_clk_code_q[above_level] >= op_next_clk_code) &&
      (op_vmin_q[above_level] >= op_next_vmin);

  // Track the op-point table validity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_clk_written_q <= '0;
      op_vmin_written_q <= '0;
      // Every entry resets to the same value, so every pair counts as rising
      op_rising_q <= '1;
    end else if (op_write) begin
      if (write_mask[0]) begin
        op_clk_written_q[write_level] <= 1'b1;
      end
      if (write_mask[CLK_CODE_W]) begin
        op_vmin_written_q[write_level] <= 1'b1;
      end
      for (int unsigned level = 1; level < NUM_LEVELS; level++) begin
        if (32'(write_level) == level) begin
          op_rising_q[level] <= rising_from_below;
        end else if (32'(write_level) == level - 1) begin
          op_rising_q[level] <= rising_to_above;
        end
      end
    end
  end

  // Commit writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_en_q <= 1'b0;
      loop_started_q <= 1'b0;
      policy_q <= POLICY_EQUAL;
      init_level_q <= level_t'(RESET_CTRL >> INIT_LEVEL_LSB);
      filt_shift_q <= FILT_SHIFT_W'(RESET_THERM_FILTER);
      trip_limit_q <= TEMP_W'(RESET_THERM_TRIP);
      trip_level_q <= LEVEL_W'(RESET_THERM_TRIP >> 16);
      crit_limit_q <= TEMP_W'(RESET_THERM_CRIT);
      hot_level_q <= LEVEL_W'(RESET_THERM_HOT);
      hot_hold_q <= TIMER_W'(RESET_THERM_HOT >> 16);
      pkg_limit_q <= BUDGET_W'(RESET_CAP_PKG_LIMIT);
      therm_limit_q <= TEMP_W'(RESET_CAP_THERM_LIMIT);
      gain_q[0] <= GAIN_W'(RESET_CAP_PKG_GAIN);
      gain_q[1] <= GAIN_W'(RESET_CAP_PKG_GAIN >> 16);
      gain_q[2] <= GAIN_W'(RESET_CAP_RAIL_GAIN);
      gain_q[3] <= GAIN_W'(RESET_CAP_RAIL_GAIN >> 16);
      gain_q[4] <= GAIN_W'(RESET_CAP_THERM_GAIN);
      gain_q[5] <= GAIN_W'(RESET_CAP_THERM_GAIN >> 16);
      pkg_max_q <= BUDGET_W'(RESET_CAP_PKG_MAX);
      rail_max_q <= BUDGET_W'(RESET_CAP_RAIL_MAX);
      core_max_q <= POWER_W'(RESET_CAP_CORE_MAX);
      for (int unsigned rail = 0; rail < NUM_RAILS; rail++) begin
        rail_limit_q[rail] <= RAIL_CURRENT_W'(RESET_CAP_RAIL_LIMIT);
      end
      wake_activity_q <= ACTIVITY_W'(RESET_ALLOC_WAKE_ACTIVITY);
      min_activity_q <= ACTIVITY_W'(RESET_ALLOC_MIN_ACTIVITY);
      slew_step_q <= SLEW_W'(RESET_SEQ_SLEW);
      settle_q <= TIMER_W'(RESET_SEQ_SETTLE);
      vreg_timeout_q <= TIMER_W'(RESET_SEQ_VREG_TIMEOUT);
      clk_timeout_q <= TIMER_W'(RESET_SEQ_CLK_TIMEOUT);
      for (int unsigned word = 0; word < LIMIT_WORDS; word++) begin
        sw_limit_q[word] <= RESET_SEQ_SW_LIMIT;
      end
      for (int unsigned level = 0; level < NUM_LEVELS; level++) begin
        op_clk_code_q[level] <= CLK_CODE_W'(RESET_OP_POINT);
        op_vmin_q[level] <= VCODE_W'(RESET_OP_POINT >> 8);
      end
      pol_count_q <= POL_COUNT_W'(RESET_POL_COUNT);
      pol_gain_q  <= GAIN_W'(RESET_POL_HYBRID);
      pol_guard_q <= VRAIL_W'(RESET_POL_HYBRID >> 16);
      for (int unsigned word = 0; word < CLASS_WORDS; word++) begin
        pol_class_q[word] <= RESET_POL_CLASS;
      end
    end else if (write_valid) begin
      case (write_word)
        W_CTRL: begin
          loop_en_q <= write_next[0];
          policy_q <= policy_e'(write_next[POLICY_LSB+:3]);
          init_level_q <= write_next[INIT_LEVEL_LSB+:LEVEL_W];
          if (write_next[0]) begin
            loop_started_q <= 1'b1;
          end
        end
        W_THERM_FILTER: filt_shift_q <= write_next[FILT_SHIFT_W-1:0];
        W_THERM_TRIP: begin
          trip_limit_q <= write_next[TEMP_W-1:0];
          trip_level_q <= write_next[16+:LEVEL_W];
        end
        W_THERM_CRIT: crit_limit_q <= write_next[TEMP_W-1:0];
        W_THERM_HOT: begin
          hot_level_q <= write_next[LEVEL_W-1:0];
          hot_hold_q  <= write_next[16+:TIMER_W];
        end
        W_CAP_PKG_LIMIT: pkg_limit_q <= write_next[BUDGET_W-1:0];
        W_CAP_THERM_LIMIT: therm_limit_q <= write_next[TEMP_W-1:0];
        W_CAP_PKG_GAIN: {gain_q[1], gain_q[0]} <= write_next;
        W_CAP_RAIL_GAIN: {gain_q[3], gain_q[2]} <= write_next;
        W_CAP_THERM_GAIN: {gain_q[5], gain_q[4]} <= write_next;
        W_CAP_PKG_MAX: pkg_max_q <= write_next[BUDGET_W-1:0];
        W_CAP_RAIL_MAX: rail_max_q <= write_next[BUDGET_W-1:0];
        W_CAP_CORE_MAX: core_max_q <= write_next[POWER_W-1:0];
        W_ALLOC_WAKE: wake_activity_q <= write_next[ACTIVITY_W-1:0];
        W_ALLOC_MIN: min_activity_q <= write_next[ACTIVITY_W-1:0];
        W_SEQ_SLEW: slew_step_q <= write_next[SLEW_W-1:0];
        W_SEQ_SETTLE: settle_q <= write_next[TIMER_W-1:0];
        W_SEQ_VREG_TIMEOUT: vreg_timeout_q <= write_next[TIMER_W-1:0];
        W_SEQ_CLK_TIMEOUT: clk_timeout_q <= write_next[TIMER_W-1:0];
        W_POL_COUNT: pol_count_q <= write_next[POL_COUNT_W-1:0];
        W_POL_HYBRID: {pol_guard_q, pol_gain_q} <= write_next;
        default: begin
          if (rail_array(write_word)) begin
            rail_limit_q[write_rail] <= write_next[RAIL_CURRENT_W-1:0];
          end
          if (limit_array(write_word)) begin
            sw_limit_q[write_limit] <= write_next;
          end
          if (op_array(write_word)) begin
            op_clk_code_q[write_level] <= op_next_clk_code;
            op_vmin_q[write_level] <= op_next_vmin;
          end
          if (class_array(write_word)) begin
            pol_class_q[write_class] <= write_next;
          end
        end
      endcase
    end
  end

  // Drive the configuration
  assign cfg.loop_en = loop_en_q;
  assign cfg.loop_started = loop_started_q;
  assign cfg.policy = policy_q;
  assign cfg.pol_count = pol_count_q;
  assign cfg.pol_gain = pol_gain_q;
  assign cfg.pol_guard = pol_guard_q;
  assign cfg.init_level = init_level_q;
  assign cfg.filt_shift = filt_shift_q;
  assign cfg.trip_limit = trip_limit_q;
  assign cfg.trip_level = trip_level_q;
  assign cfg.crit_limit = crit_limit_q;
  assign cfg.hot_level = hot_level_q;
  assign cfg.hot_hold = hot_hold_q;
  assign cfg.pkg_limit = pkg_limit_q;
  assign cfg.rail_limit = rail_limit_q;
  assign cfg.therm_limit = therm_limit_q;
  assign cfg.kp_pkg = gain_q[0];
  assign cfg.ki_pkg = gain_q[1];
  assign cfg.kp_rail = gain_q[2];
  assign cfg.ki_rail = gain_q[3];
  assign cfg.kp_therm = gain_q[4];
  assign cfg.ki_therm = gain_q[5];
  assign cfg.pkg_max = pkg_max_q;
  assign cfg.rail_max = rail_max_q;
  assign cfg.core_max = core_max_q;
  assign cfg.wake_activity = wake_activity_q;
  assign cfg.min_activity = min_activity_q;
  assign cfg.slew_step = slew_step_q;
  assign cfg.settle = settle_q;
  assign cfg.vreg_timeout = vreg_timeout_q;
  assign cfg.clk_timeout = clk_timeout_q;
  assign cfg.op_clk_code = op_clk_code_q;
  assign cfg.op_vmin = op_vmin_q;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      cfg.sw_floor[core]   = sw_limit_q[core>>2][(core&3)*8+:LEVEL_W];
      cfg.sw_ceiling[core] = sw_limit_q[core>>2][(core&3)*8+4+:LEVEL_W];
      cfg.pol_class[core]  = pol_class_q[core>>3][(core&7)*4+:CLASS_W];
    end
  end

endmodule
