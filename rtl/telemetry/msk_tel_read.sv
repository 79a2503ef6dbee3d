// Snapshot read pipeline

module msk_tel_read
  import msk_pkg::*;
  import msk_regmap_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned INT_W = ENERGY_W,
    parameter int unsigned CYCLE_W = RES_W,
    parameter int unsigned COUNTERS = 3 + NUM_REASONS,
    parameter int unsigned WORD_W = APB_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [WORD_W-1:0] word,
    input logic [NUM_CORES-1:0][INT_W-1:0] core_energy,
    input logic [NUM_RAILS-1:0][INT_W-1:0] rail_energy,
    input logic [INT_W-1:0] package_energy,
    input logic [NUM_CORES-1:0][COUNTERS-1:0][CYCLE_W-1:0] cycles,
    output logic valid,
    output logic [APB_DATA_W-1:0] rdata
);

  localparam int unsigned WIDE_W = 2 * APB_DATA_W;
  localparam int unsigned CORE_W = $clog2(MAX_CORES);
  localparam int unsigned RAIL_W = $clog2(MAX_RAILS);
  localparam int unsigned ITEM_W = 5;
  localparam int unsigned ITEMS = 1 << ITEM_W;
  localparam int unsigned RES_FIELD_W = 3;
  localparam int unsigned THR_FIELD_W = 4;
  localparam int unsigned RES_WORDS = 6;
  localparam int unsigned THR_WORDS = 2 * NUM_REASONS;
  localparam int unsigned MEMBER_W = 2;
  localparam int unsigned MEMBERS = 1 << MEMBER_W;
  localparam int unsigned GROUPS = (NUM_CORES + MEMBERS - 1) / MEMBERS;
  localparam int unsigned BLOCKS = (GROUPS + MEMBERS - 1) / MEMBERS;
  localparam int unsigned MISC_ITEMS = 2 * MAX_RAILS + 2;

  // Item numbers within a core: energy 0-1, residency 8-13, reasons 16-27
  localparam logic [ITEM_W-1:0] ITEM_RES = ITEM_W'(8);
  localparam logic [ITEM_W-1:0] ITEM_THR = ITEM_W'(16);
  localparam int unsigned MISC_PACKAGE = 2 * MAX_RAILS;

  localparam logic [WORD_W-1:0] W_PKG_LO = WORD_W'(ADDR_TEL_PKG_ENERGY_LO >> 2);
  localparam logic [WORD_W-1:0] W_PKG_HI = WORD_W'(ADDR_TEL_PKG_ENERGY_HI >> 2);
  localparam logic [WORD_W-1:0] W_CORE_FIRST = WORD_W'(ADDR_TEL_CORE_ENERGY_LO >> 2);
  localparam logic [WORD_W-1:0] W_CORE_LAST = WORD_W'(32'(W_CORE_FIRST) + 2 * NUM_CORES - 1);
  localparam logic [WORD_W-1:0] W_RAIL_FIRST = WORD_W'(ADDR_TEL_RAIL_ENERGY_LO >> 2);
  localparam logic [WORD_W-1:0] W_RAIL_LAST = WORD_W'(32'(W_RAIL_FIRST) + 2 * NUM_RAILS - 1);
  localparam logic [WORD_W-1:0] W_RES_BASE = WORD_W'(ADDR_TEL_RES_ACTIVE_LO >> 2);
  localparam logic [WORD_W-1:0] W_THR_BASE = WORD_W'(ADDR_TEL_THR_PKG_LO >> 2);

  // Lay out the words of every core, rail and the package
  logic [GROUPS*MEMBERS-1:0][ITEMS-1:0][APB_DATA_W-1:0] core_words;
  logic [MISC_ITEMS-1:0][APB_DATA_W-1:0] misc_words;

  function automatic logic [1:0][APB_DATA_W-1:0] halves(input logic [WIDE_W-1:0] value);
    return value;
  endfunction

  always_comb begin
    for (int c = 0; c < GROUPS * MEMBERS; c++) begin
      for (int i = 0; i < ITEMS; i++) core_words[c][i] = '0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_words[c][1:0] = halves(WIDE_W'(core_energy[c]));
      for (int k = 0; k < COUNTERS; k++) begin
        automatic
        int unsigned
        first = (k < 3) ? 32'(ITEM_RES) + 2 * k : 32'(ITEM_THR) + 2 * (k - 3);
        core_words[c][first+:2] = halves(WIDE_W'(cycles[c][k]));
      end
    end
    for (int i = 0; i < MISC_ITEMS; i++) misc_words[i] = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      misc_words[2*r+:2] = halves(WIDE_W'(rail_energy[r]));
    end
    misc_words[MISC_PACKAGE+:2] = halves(WIDE_W'(package_energy));
  end

  // Decode the word into a core and item, or a rail or package item
  logic energy_hit;
  logic res_hit;
  logic thr_hit;
  logic rail_hit;
  logic package_hit;
  logic [CORE_W:0] energy_offset;
  logic [RAIL_W:0] rail_offset;
  logic [CORE_W-1:0] core;
  logic [ITEM_W-1:0] item;
  logic [ITEM_W-1:0] misc_item;

  assign energy_hit = (word >= W_CORE_FIRST) && (word <= W_CORE_LAST);
  assign res_hit = (word[WORD_W-1:CORE_W+RES_FIELD_W] == W_RES_BASE[WORD_W-1:CORE_W+RES_FIELD_W]) &&
      (32'(word[CORE_W+RES_FIELD_W-1:RES_FIELD_W]) < NUM_CORES) &&
      (32'(word[RES_FIELD_W-1:0]) < RES_WORDS);
  assign thr_hit = (word[WORD_W-1:CORE_W+THR_FIELD_W] == W_THR_BASE[WORD_W-1:CORE_W+THR_FIELD_W]) &&
      (32'(word[CORE_W+THR_FIELD_W-1:THR_FIELD_W]) < NUM_CORES) &&
      (32'(word[THR_FIELD_W-1:0]) < THR_WORDS);
  assign rail_hit = (word >= W_RAIL_FIRST) && (word <= W_RAIL_LAST);
  assign package_hit = (word == W_PKG_LO) || (word == W_PKG_HI);
  assign energy_offset = (CORE_W + 1)'(word) - (CORE_W + 1)'(W_CORE_FIRST);
  assign rail_offset = (RAIL_W + 1)'(word) - (RAIL_W + 1)'(W_RAIL_FIRST);

  always_comb begin
    if (res_hit) begin
      core = word[CORE_W+RES_FIELD_W-1:RES_FIELD_W];
      item = ITEM_RES | ITEM_W'(word[RES_FIELD_W-1:0]);
    end else if (thr_hit) begin
      core = word[CORE_W+THR_FIELD_W-1:THR_FIELD_W];
      item = ITEM_THR | ITEM_W'(word[THR_FIELD_W-1:0]);
    end else begin
      core = energy_offset[CORE_W:1];
      item = ITEM_W'(energy_offset[0]);
    end
    misc_item = package_hit ? ITEM_W'(MISC_PACKAGE) | ITEM_W'(word[0]) : ITEM_W'(rail_offset);
  end

  // Stage 1, decoded request
  logic [3:0] valid_q;
  logic core_hit_q[3];
  logic misc_hit_q[3];
  logic [CORE_W-1:0] core_q[3];
  logic [ITEM_W-1:0] item_q;
  logic [ITEM_W-1:0] misc_item_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], start};
    end
  end

  // Decode the request, and carry the region and core along. One process
  // writes every stage, because the carry's loop index makes each array its
  // whole target.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_hit_q[0] <= 1'b0;
      misc_hit_q[0] <= 1'b0;
      core_q[0] <= '0;
      for (int s = 1; s < 3; s++) begin
        core_hit_q[s] <= 1'b0;
        misc_hit_q[s] <= 1'b0;
        core_q[s] <= '0;
      end
      item_q <= '0;
      misc_item_q <= '0;
    end else begin
      if (start) begin
        core_hit_q[0] <= energy_hit || res_hit || thr_hit;
        misc_hit_q[0] <= rail_hit || package_hit;
        core_q[0] <= core;
        item_q <= item;
        misc_item_q <= misc_item;
      end
      for (int s = 1; s < 3; s++) begin
        if (valid_q[s-1]) begin
          core_hit_q[s] <= core_hit_q[s-1];
          misc_hit_q[s] <= misc_hit_q[s-1];
          core_q[s] <= core_q[s-1];
        end
      end
    end
  end

  // Stage 2, one word per group of four cores
  logic [GROUPS-1:0][APB_DATA_W-1:0] group_q;
  logic [APB_DATA_W-1:0] misc_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q   <= '0;
      misc_q[0] <= '0;
    end else if (valid_q[0]) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_q[g] <= core_words[MEMBERS*g+32'(core_q[0][MEMBER_W-1:0])][item_q];
      end
      misc_q[0] <= (32'(misc_item_q) < MISC_ITEMS) ? misc_words[misc_item_q] : '0;
    end
  end

  // Stage 3, one word per block of four groups
  logic [BLOCKS-1:0][APB_DATA_W-1:0] block_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_q   <= '0;
      misc_q[1] <= '0;
    end else if (valid_q[1]) begin
      for (int b = 0; b < BLOCKS; b++) begin
        automatic int unsigned g = MEMBERS * b + 32'(core_q[1][2*MEMBER_W-1:MEMBER_W]);
        block_q[b] <= (g < GROUPS) ? group_q[g] : '0;
      end
      misc_q[1] <= misc_q[0];
    end
  end

  // Stage 4, the word read
  logic [APB_DATA_W-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (valid_q[2]) begin
      automatic int unsigned b = 32'(core_q[2][CORE_W-1:2*MEMBER_W]);
      if (core_hit_q[2] && b < BLOCKS) begin
        rdata_q <= block_q[b];
      end else if (misc_hit_q[2]) begin
        rdata_q <= misc_q[1];
      end else begin
        rdata_q <= '0;
      end
    end
  end

  assign valid = valid_q[3];
  assign rdata = rdata_q;

endmodule
