// Register block configuration of the rail model, droop, ramp, idle and telemetry units

module msk_regs_units
  import msk_pkg::*;
  import msk_regmap_pkg::*;
#(
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned WORD_W = APB_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,

    // Setup-cycle lookup
    input logic [WORD_W-1:0] lookup_word,
    output logic lookup_hit,
    output logic [APB_DATA_W-1:0] lookup_rdata,

    // Write commit
    input logic write_valid,
    input logic [WORD_W-1:0] write_word,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,

    input logic apply_pending,

    msk_cfg_if.regs cfg
);

  localparam int unsigned RAIL_INDEX_W = $clog2(MAX_RAILS);
  localparam int unsigned TERM_INDEX_W = 4;
  localparam int unsigned RAIL_SLOTS = 1 << RAIL_INDEX_W;
  localparam int unsigned TERM_SLOTS = 1 << TERM_INDEX_W;
  localparam int unsigned COEF_INDEX_W = RAIL_INDEX_W + TERM_INDEX_W;

  // Word addresses
  localparam logic [WORD_W-1:0] W_RM_COEF = WORD_W'(ADDR_RM_A11 >> 2);
  localparam logic [WORD_W-1:0] W_RM_HORIZON = WORD_W'(ADDR_RM_HORIZON >> 2);
  localparam logic [WORD_W-1:0] W_RM_CTRL = WORD_W'(ADDR_RM_CTRL >> 2);
  localparam logic [WORD_W-1:0] W_DROOP_STRETCH = WORD_W'(ADDR_DROOP_STRETCH >> 2);
  localparam logic [WORD_W-1:0] W_DROOP_THROTTLE = WORD_W'(ADDR_DROOP_THROTTLE >> 2);
  localparam logic [WORD_W-1:0] W_DROOP_PERSIST = WORD_W'(ADDR_DROOP_PERSIST >> 2);
  localparam logic [WORD_W-1:0] W_DROOP_RELEASE = WORD_W'(ADDR_DROOP_RELEASE >> 2);
  localparam logic [WORD_W-1:0] W_RAMP_CONCURRENT = WORD_W'(ADDR_RAMP_CONCURRENT >> 2);
  localparam logic [WORD_W-1:0] W_RAMP_BUCKET = WORD_W'(ADDR_RAMP_BUCKET >> 2);
  localparam logic [WORD_W-1:0] W_RAMP_REFILL = WORD_W'(ADDR_RAMP_REFILL >> 2);
  localparam logic [WORD_W-1:0] W_RAMP_TIME = WORD_W'(ADDR_RAMP_TIME >> 2);
  localparam logic [WORD_W-1:0] W_RAMP_AGE = WORD_W'(ADDR_RAMP_AGE >> 2);
  localparam logic [WORD_W-1:0] W_RAMP_STEP = WORD_W'(ADDR_RAMP_STEP >> 2);
  localparam logic [WORD_W-1:0] W_IDLE_TIMEOUT = WORD_W'(ADDR_IDLE_TIMEOUT >> 2);
  localparam logic [WORD_W-1:0] W_IDLE_WAKE = WORD_W'(ADDR_IDLE_WAKE >> 2);
  localparam logic [WORD_W-1:0] W_TEL_CTRL = WORD_W'(ADDR_TEL_CTRL >> 2);
  localparam logic [WORD_W-1:0] W_TEL_SCALE = WORD_W'(ADDR_TEL_SCALE >> 2);

  // Field positions
  localparam int unsigned RELEASE_LSB = 8;
  localparam int unsigned APPLY_BIT = 1;
  localparam int unsigned APPLY_PENDING_BIT = 8;
  localparam int unsigned SNAPSHOT_BIT = 0;

  // Rail model
  logic rm_enable_q;
  rm_coef_t [NUM_RAILS-1:0][RM_TERMS-1:0] rm_coef_q;
  logic [RM_HORIZON_W-1:0] rm_horizon_q;

  // Droop response
  droop_t stretch_threshold_q;
  droop_t stretch_release_q;
  droop_t throttle_threshold_q;
  droop_t throttle_release_q;
  timer_t droop_persist_q;
  timer_t droop_release_q;

  // Ramp limiter
  logic [RAMP_CONC_W-1:0] ramp_concurrent_q;
  rail_current_t ramp_bucket_q;
  current_t ramp_refill_q;
  timer_t ramp_time_q;
  timer_t ramp_age_q;
  current_t [NUM_LEVELS-1:0] ramp_step_q;

  // Idle states and telemetry
  timer_t idle_timeout_q;
  level_t wake_level_q;
  logic [TEL_SCALE_W-1:0] tel_scale_q;

  // Register images
  typedef struct packed {
    logic [APB_DATA_W-1:0] rm_horizon;
    logic [APB_DATA_W-1:0] rm_ctrl;
    logic [APB_DATA_W-1:0] droop_stretch;
    logic [APB_DATA_W-1:0] droop_throttle;
    logic [APB_DATA_W-1:0] droop_persist;
    logic [APB_DATA_W-1:0] droop_release;
    logic [APB_DATA_W-1:0] ramp_concurrent;
    logic [APB_DATA_W-1:0] ramp_bucket;
    logic [APB_DATA_W-1:0] ramp_refill;
    logic [APB_DATA_W-1:0] ramp_time;
    logic [APB_DATA_W-1:0] ramp_age;
    logic [APB_DATA_W-1:0] idle_timeout;
    logic [APB_DATA_W-1:0] idle_wake;
    logic [APB_DATA_W-1:0] tel_scale;
    logic [RAIL_SLOTS-1:0][TERM_SLOTS-1:0][APB_DATA_W-1:0] rm_coef;
    logic [NUM_LEVELS-1:0][APB_DATA_W-1:0] ramp_step;
  } images_t;

  images_t images;

  always_comb begin
    images.rm_horizon = APB_DATA_W'(rm_horizon_q);
    images.rm_ctrl = (APB_DATA_W'(apply_pending) << APPLY_PENDING_BIT) | APB_DATA_W'(rm_enable_q);
    images.droop_stretch = APB_DATA_W'({stretch_release_q, 4'b0, stretch_threshold_q});
    images.droop_throttle = APB_DATA_W'({throttle_release_q, 4'b0, throttle_threshold_q});
    images.droop_persist = APB_DATA_W'(droop_persist_q);
    images.droop_release = APB_DATA_W'(droop_release_q);
    images.ramp_concurrent = APB_DATA_W'(ramp_concurrent_q);
    images.ramp_bucket = APB_DATA_W'(ramp_bucket_q);
    images.ramp_refill = APB_DATA_W'(ramp_refill_q);
    images.ramp_time = APB_DATA_W'(ramp_time_q);
    images.ramp_age = APB_DATA_W'(ramp_age_q);
    images.idle_timeout = APB_DATA_W'(idle_timeout_q);
    images.idle_wake = APB_DATA_W'(wake_level_q);
    images.tel_scale = APB_DATA_W'(tel_scale_q);
    images.rm_coef = '0;
    for (int unsigned rail = 0; rail < NUM_RAILS; rail++) begin
      for (int unsigned term = 0; term < RM_TERMS; term++) begin
        images.rm_coef[rail][term] = rm_coef_q[rail][term];
      end
    end
    for (int unsigned level = 0; level < NUM_LEVELS; level++) begin
      images.ramp_step[level] = APB_DATA_W'(ramp_step_q[level]);
    end
  end

  // Decode arrays, the index bits take no part in the base compare
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic coef_array(input logic [WORD_W-1:0] word);
    return (word[WORD_W-1:COEF_INDEX_W] == W_RM_COEF[WORD_W-1:COEF_INDEX_W]) &&
        (32'(word[COEF_INDEX_W-1:TERM_INDEX_W]) < NUM_RAILS) &&
        (32'(word[TERM_INDEX_W-1:0]) < RM_TERMS);
  endfunction

  function automatic logic step_array(input logic [WORD_W-1:0] word);
    return word[WORD_W-1:LEVEL_W] == W_RAMP_STEP[WORD_W-1:LEVEL_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Read a register image by word address, with a hit bit on top
  // Every word is decoded on its own and the hits are ORed, because the
  // decodes never overlap and a priority chain is too slow for the port.
  function automatic logic [APB_DATA_W:0] image(input logic [WORD_W-1:0] word,
                                                input images_t state);
    logic [RAIL_INDEX_W-1:0] rail;
    logic [TERM_INDEX_W-1:0] term;
    level_t level;
    logic [APB_DATA_W:0] result;
    rail  = word[TERM_INDEX_W+:RAIL_INDEX_W];
    term  = word[TERM_INDEX_W-1:0];
    level = word[LEVEL_W-1:0];
    result = '0;

    // Single words
    if (word == W_RM_HORIZON) result |= {1'b1, state.rm_horizon};
    if (word == W_RM_CTRL) result |= {1'b1, state.rm_ctrl};
    if (word == W_DROOP_STRETCH) result |= {1'b1, state.droop_stretch};
    if (word == W_DROOP_THROTTLE) result |= {1'b1, state.droop_throttle};
    if (word == W_DROOP_PERSIST) result |= {1'b1, state.droop_persist};
    if (word == W_DROOP_RELEASE) result |= {1'b1, state.droop_release};
    if (word == W_RAMP_CONCURRENT) result |= {1'b1, state.ramp_concurrent};
    if (word == W_RAMP_BUCKET) result |= {1'b1, state.ramp_bucket};
    if (word == W_RAMP_REFILL) result |= {1'b1, state.ramp_refill};
    if (word == W_RAMP_TIME) result |= {1'b1, state.ramp_time};
    if (word == W_RAMP_AGE) result |= {1'b1, state.ramp_age};
    if (word == W_IDLE_TIMEOUT) result |= {1'b1, state.idle_timeout};
    if (word == W_IDLE_WAKE) result |= {1'b1, state.idle_wake};
    if (word == W_TEL_CTRL) result |= {1'b1, APB_DATA_W'(0)};
    if (word == W_TEL_SCALE) result |= {1'b1, state.tel_scale};

    // Arrays
    if (coef_array(word)) result |= {1'b1, state.rm_coef[rail][term]};
    if (step_array(word)) result |= {1'b1, state.ramp_step[level]};
    return result;
  endfunction

  assign {lookup_hit, lookup_rdata} = image(lookup_word, images);

  // Merge the write into the image of its register, whose hit bit is not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic [APB_DATA_W:0] write_image;
  // verilator lint_on UNUSEDSIGNAL
  logic [APB_DATA_W-1:0] write_next;
  logic [APB_DATA_W-1:0] write_ones;
  logic [RAIL_INDEX_W-1:0] write_rail;
  logic [TERM_INDEX_W-1:0] write_term;
  level_t write_level;

  assign write_image = image(write_word, images);
  assign write_next  = (write_image[APB_DATA_W-1:0] & ~write_mask) | (write_data & write_mask);
  assign write_ones  = write_valid ? (write_data & write_mask) : '0;
  assign write_rail  = write_word[TERM_INDEX_W+:RAIL_INDEX_W];
  assign write_term  = write_word[TERM_INDEX_W-1:0];
  assign write_level = write_word[LEVEL_W-1:0];

  // Commit writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rm_enable_q <= RESET_RM_CTRL[0];
      rm_coef_q <= '0;
      rm_horizon_q <= RM_HORIZON_W'(RESET_RM_HORIZON);
      stretch_threshold_q <= DROOP_W'(RESET_DROOP_STRETCH);
      stretch_release_q <= DROOP_W'(RESET_DROOP_STRETCH >> RELEASE_LSB);
      throttle_threshold_q <= DROOP_W'(RESET_DROOP_THROTTLE);
      throttle_release_q <= DROOP_W'(RESET_DROOP_THROTTLE >> RELEASE_LSB);
      droop_persist_q <= TIMER_W'(RESET_DROOP_PERSIST);
      droop_release_q <= TIMER_W'(RESET_DROOP_RELEASE);
      ramp_concurrent_q <= RAMP_CONC_W'(RESET_RAMP_CONCURRENT);
      ramp_bucket_q <= RAIL_CURRENT_W'(RESET_RAMP_BUCKET);
      ramp_refill_q <= CURRENT_W'(RESET_RAMP_REFILL);
      ramp_time_q <= TIMER_W'(RESET_RAMP_TIME);
      ramp_age_q <= TIMER_W'(RESET_RAMP_AGE);
      // Reset the step table rising, so that a frequency increase is charged before it is programmed
      for (int unsigned level = 0; level < NUM_LEVELS; level++) begin
        ramp_step_q[level] <= CURRENT_W'(RESET_RAMP_STEP + RESET_STEP_RAMP_STEP * level);
      end
      idle_timeout_q <= TIMER_W'(RESET_IDLE_TIMEOUT);
      wake_level_q <= LEVEL_W'(RESET_IDLE_WAKE);
      tel_scale_q <= TEL_SCALE_W'(RESET_TEL_SCALE);
    end else if (write_valid) begin
      case (write_word)
        W_RM_HORIZON: rm_horizon_q <= write_next[RM_HORIZON_W-1:0];
        W_RM_CTRL: rm_enable_q <= write_next[0];
        W_DROOP_STRETCH: begin
          stretch_threshold_q <= write_next[DROOP_W-1:0];
          stretch_release_q   <= write_next[RELEASE_LSB+:DROOP_W];
        end
        W_DROOP_THROTTLE: begin
          throttle_threshold_q <= write_next[DROOP_W-1:0];
          throttle_release_q   <= write_next[RELEASE_LSB+:DROOP_W];
        end
        W_DROOP_PERSIST: droop_persist_q <= write_next[TIMER_W-1:0];
        W_DROOP_RELEASE: droop_release_q <= write_next[TIMER_W-1:0];
        W_RAMP_CONCURRENT: ramp_concurrent_q <= write_next[RAMP_CONC_W-1:0];
        W_RAMP_BUCKET: ramp_bucket_q <= write_next[RAIL_CURRENT_W-1:0];
        W_RAMP_REFILL: ramp_refill_q <= write_next[CURRENT_W-1:0];
        W_RAMP_TIME: ramp_time_q <= write_next[TIMER_W-1:0];
        W_RAMP_AGE: ramp_age_q <= write_next[TIMER_W-1:0];
        W_IDLE_TIMEOUT: idle_timeout_q <= write_next[TIMER_W-1:0];
        W_IDLE_WAKE: wake_level_q <= write_next[LEVEL_W-1:0];
        W_TEL_SCALE: tel_scale_q <= write_next[TEL_SCALE_W-1:0];
        default: begin
          if (coef_array(write_word)) begin
            rm_coef_q[write_rail][write_term] <= write_next;
          end
          if (step_array(write_word)) begin
            ramp_step_q[write_level] <= write_next[CURRENT_W-1:0];
          end
        end
      endcase
    end
  end

  // Pulse apply and snapshot in the cycle the write completes
  assign cfg.rm_apply = (write_word == W_RM_CTRL) && write_ones[APPLY_BIT];
  assign cfg.tel_snapshot = (write_word == W_TEL_CTRL) && write_ones[SNAPSHOT_BIT];

  // Drive the configuration
  assign cfg.rm_enable = rm_enable_q;
  assign cfg.rm_coef = rm_coef_q;
  assign cfg.rm_horizon = rm_horizon_q;
  assign cfg.stretch_threshold = stretch_threshold_q;
  assign cfg.stretch_release = stretch_release_q;
  assign cfg.throttle_threshold = throttle_threshold_q;
  assign cfg.throttle_release = throttle_release_q;
  assign cfg.droop_persist = droop_persist_q;
  assign cfg.droop_release = droop_release_q;
  assign cfg.ramp_concurrent = ramp_concurrent_q;
  assign cfg.ramp_bucket = ramp_bucket_q;
  assign cfg.ramp_refill = ramp_refill_q;
  assign cfg.ramp_time = ramp_time_q;
  assign cfg.ramp_age = ramp_age_q;
  assign cfg.ramp_step = ramp_step_q;
  assign cfg.idle_timeout = idle_timeout_q;
  assign cfg.wake_level = wake_level_q;
  assign cfg.tel_scale = tel_scale_q;

endmodule
