// Double-buffered estimation tables

module msk_regs_tables
  import msk_pkg::*;
  import msk_regmap_pkg::*;
#(
    parameter int unsigned NUM_EVENTS = 16,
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
    // Every table entry fits in the lower half of a word, so the upper half of a write is unused
    // verilator lint_off UNUSEDSIGNAL
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,
    // verilator lint_on UNUSEDSIGNAL

    input logic window_close,

    msk_cfg_if.regs cfg
);

  localparam int unsigned EVENT_INDEX_W = $clog2(MAX_EVENTS);
  localparam int unsigned LEAK_INDEX_W = $clog2(LEAK_ENTRIES);
  localparam int unsigned EVENT_SLOTS = 1 << EVENT_INDEX_W;
  localparam int unsigned LEAK_SLOTS = 1 << LEAK_INDEX_W;

  localparam logic [WORD_W-1:0] W_TABLE_CTRL = WORD_W'(ADDR_TABLE_CTRL >> 2);
  localparam logic [WORD_W-1:0] W_EST_COEF = WORD_W'(ADDR_EST_COEF >> 2);
  localparam logic [WORD_W-1:0] W_EST_FREQ = WORD_W'(ADDR_EST_FREQ >> 2);
  localparam logic [WORD_W-1:0] W_EST_RET_FRAC = WORD_W'(ADDR_EST_RET_FRAC >> 2);
  localparam logic [WORD_W-1:0] W_EST_LEAK = WORD_W'(ADDR_EST_LEAK >> 2);

  localparam int unsigned SWAP_PENDING_LSB = 8;

  // Two banks of every table
  coef_t [1:0][NUM_EVENTS-1:0] coef_q;
  freq_t [1:0][NUM_LEVELS-1:0] freq_q;
  leak_t [1:0][LEAK_ENTRIES-1:0] leak_q;
  logic [1:0][RET_FRAC_W-1:0] ret_frac_q;
  logic active_q;
  logic pending_q;

  // Decode table entries
  function automatic logic coef_array(input logic [WORD_W-1:0] word);
    return (word[WORD_W-1:EVENT_INDEX_W] == W_EST_COEF[WORD_W-1:EVENT_INDEX_W]) &&
        (32'(word[EVENT_INDEX_W-1:0]) < NUM_EVENTS);
  endfunction

  // The level bits select the entry and take no part in the decode
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic freq_array(input logic [WORD_W-1:0] word);
    return word[WORD_W-1:LEVEL_W] == W_EST_FREQ[WORD_W-1:LEVEL_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic leak_array(input logic [WORD_W-1:0] word);
    return (word >= W_EST_LEAK) && (word < W_EST_LEAK + WORD_W'(LEAK_ENTRIES));
  endfunction

  function automatic logic [LEAK_INDEX_W-1:0] leak_index(input logic [WORD_W-1:0] word);
    return LEAK_INDEX_W'(word - W_EST_LEAK);
  endfunction

  // Read the shadow bank in the setup cycle
  logic shadow;
  logic [EVENT_INDEX_W-1:0] lookup_event;
  level_t lookup_level;

  assign shadow = !active_q;
  assign lookup_event = lookup_word[EVENT_INDEX_W-1:0];
  assign lookup_level = lookup_word[LEVEL_W-1:0];

  // Pad the shadow tables to every index value
  coef_t [EVENT_SLOTS-1:0] coef_view;
  leak_t [ LEAK_SLOTS-1:0] leak_view;

  always_comb begin
    coef_view = '0;
    coef_view[NUM_EVENTS-1:0] = coef_q[shadow];
    leak_view = '0;
    leak_view[LEAK_ENTRIES-1:0] = leak_q[shadow];
  end

  // Decode every table on its own and OR the hits, because the decodes never
  // overlap and a priority chain is too slow for the port
  always_comb begin
    lookup_hit   = 1'b0;
    lookup_rdata = '0;
    if (lookup_word == W_TABLE_CTRL) begin
      lookup_hit = 1'b1;
      lookup_rdata[SWAP_PENDING_LSB] |= pending_q;
      lookup_rdata[SWAP_PENDING_LSB+1] |= active_q;
    end
    if (lookup_word == W_EST_RET_FRAC) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(ret_frac_q[shadow]);
    end
    if (coef_array(lookup_word)) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(coef_view[lookup_event]);
    end
    if (freq_array(lookup_word)) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(freq_q[shadow][lookup_level]);
    end
    if (leak_array(lookup_word)) begin
      lookup_hit = 1'b1;
      lookup_rdata |= APB_DATA_W'(leak_view[leak_index(lookup_word)]);
    end
  end

  // Swap on the closing edge
  logic swap_request;
  logic swap_now;
  logic write_bank;

  assign swap_request = write_valid && (write_word == W_TABLE_CTRL) && write_mask[0] &&
      write_data[0];
  assign swap_now = window_close && (pending_q || swap_request);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (swap_now) begin
        active_q  <= !active_q;
        pending_q <= 1'b0;
      end else if (swap_request) begin
        pending_q <= 1'b1;
      end
    end
  end

  // A write on the swap edge lands in the bank that becomes the shadow
  assign write_bank = swap_now ? active_q : !active_q;

  logic [EVENT_INDEX_W-1:0] write_event;
  level_t write_level;
  coef_t coef_next;
  freq_t freq_next;
  leak_t leak_next;
  logic [RET_FRAC_W-1:0] ret_frac_next;

  // Pad the written bank as the shadow one above
  coef_t [EVENT_SLOTS-1:0] coef_write_view;
  leak_t [LEAK_SLOTS-1:0] leak_write_view;

  always_comb begin
    coef_write_view = '0;
    coef_write_view[NUM_EVENTS-1:0] = coef_q[write_bank];
    leak_write_view = '0;
    leak_write_view[LEAK_ENTRIES-1:0] = leak_q[write_bank];
  end

  assign write_event = write_word[EVENT_INDEX_W-1:0];
  assign write_level = write_word[LEVEL_W-1:0];
  assign coef_next = (coef_write_view[write_event] & ~write_mask[COEF_W-1:0]) |
      (write_data[COEF_W-1:0] & write_mask[COEF_W-1:0]);
  assign freq_next = (freq_q[write_bank][write_level] & ~write_mask[FREQ_W-1:0]) |
      (write_data[FREQ_W-1:0] & write_mask[FREQ_W-1:0]);
  assign leak_next = (leak_write_view[leak_index(
      write_word
  )] & ~write_mask[LEAK_W-1:0]) | (write_data[LEAK_W-1:0] & write_mask[LEAK_W-1:0]);
  assign ret_frac_next = (ret_frac_q[write_bank] & ~write_mask[RET_FRAC_W-1:0]) |
      (write_data[RET_FRAC_W-1:0] & write_mask[RET_FRAC_W-1:0]);

  // Commit table writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_q <= '0;
      freq_q <= '0;
      leak_q <= '0;
      ret_frac_q <= '0;
    end else if (write_valid) begin
      if (coef_array(write_word)) begin
        coef_q[write_bank][write_event] <= coef_next;
      end
      if (freq_array(write_word)) begin
        freq_q[write_bank][write_level] <= freq_next;
      end
      if (leak_array(write_word)) begin
        leak_q[write_bank][leak_index(write_word)] <= leak_next;
      end
      if (write_word == W_EST_RET_FRAC) begin
        ret_frac_q[write_bank] <= ret_frac_next;
      end
    end
  end

  // Drive the active bank
  always_comb begin
    for (int unsigned level = 0; level < NUM_LEVELS; level++) begin
      cfg.level_freq[level] = freq_q[active_q][level];
    end
  end

  assign cfg.coef = coef_q[active_q];
  assign cfg.leak_grid = leak_q[active_q];
  assign cfg.ret_frac = ret_frac_q[active_q];

endmodule
