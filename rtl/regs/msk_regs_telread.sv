// Telemetry counter reads through the telemetry unit

module msk_regs_telread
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
    output logic lookup_hit,

    // Read request from the APB slave
    input logic start,
    input logic [WORD_W-1:0] word,
    output logic valid,
    output logic [APB_DATA_W-1:0] rdata,

    msk_telread_if.regs tel
);

  localparam int unsigned CORE_W = $clog2(MAX_CORES);
  localparam int unsigned RES_FIELD_W = 3;
  localparam int unsigned THR_FIELD_W = 4;
  localparam int unsigned RES_WORDS = 6;
  localparam int unsigned THR_WORDS = 2 * NUM_REASONS;

  // Word ranges of the energy counters, two words per counter
  localparam logic [WORD_W-1:0] W_PKG_FIRST = WORD_W'(ADDR_TEL_PKG_ENERGY_LO >> 2);
  localparam logic [WORD_W-1:0] W_PKG_LAST = WORD_W'(ADDR_TEL_PKG_ENERGY_HI >> 2);
  localparam logic [WORD_W-1:0] W_CORE_FIRST = WORD_W'(ADDR_TEL_CORE_ENERGY_LO >> 2);
  localparam logic [WORD_W-1:0] W_CORE_LAST = WORD_W'(32'(W_CORE_FIRST) + 2 * NUM_CORES - 1);
  localparam logic [WORD_W-1:0] W_RAIL_FIRST = WORD_W'(ADDR_TEL_RAIL_ENERGY_LO >> 2);
  localparam logic [WORD_W-1:0] W_RAIL_LAST = WORD_W'(32'(W_RAIL_FIRST) + 2 * NUM_RAILS - 1);

  // Per-core cycle counters, aligned blocks per core
  localparam logic [WORD_W-1:0] W_RES_BASE = WORD_W'(ADDR_TEL_RES_ACTIVE_LO >> 2);
  localparam logic [WORD_W-1:0] W_THR_BASE = WORD_W'(ADDR_TEL_THR_PKG_LO >> 2);

  // Decode the mapped words, an unmapped word ends in PSLVERR before it reaches the unit
  function automatic logic tel_space(input logic [WORD_W-1:0] address);
    logic energy;
    logic residency;
    logic reasons;
    energy = ((address >= W_PKG_FIRST) && (address <= W_PKG_LAST)) ||
        ((address >= W_CORE_FIRST) && (address <= W_CORE_LAST)) ||
        ((address >= W_RAIL_FIRST) && (address <= W_RAIL_LAST));
    residency = (address[WORD_W-1:CORE_W+RES_FIELD_W] ==
                 W_RES_BASE[WORD_W-1:CORE_W+RES_FIELD_W]) &&
        (32'(address[CORE_W+RES_FIELD_W-1:RES_FIELD_W]) < NUM_CORES) &&
        (32'(address[RES_FIELD_W-1:0]) < RES_WORDS);
    reasons = (address[WORD_W-1:CORE_W+THR_FIELD_W] ==
               W_THR_BASE[WORD_W-1:CORE_W+THR_FIELD_W]) &&
        (32'(address[CORE_W+THR_FIELD_W-1:THR_FIELD_W]) < NUM_CORES) &&
        (32'(address[THR_FIELD_W-1:0]) < THR_WORDS);
    return energy || residency || reasons;
  endfunction

  assign lookup_hit = tel_space(lookup_word);

  // Send the read and wait for its data
  logic waiting_q;

  assign tel.start = start && tel_space(word);
  assign tel.word  = word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (tel.start) begin
      waiting_q <= 1'b1;
    end else if (tel.valid) begin
      waiting_q <= 1'b0;
    end
  end

  assign valid = waiting_q && tel.valid;
  assign rdata = valid ? tel.rdata : '0;

endmodule
