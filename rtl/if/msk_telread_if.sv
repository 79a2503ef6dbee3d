// Telemetry snapshot read port

interface msk_telread_if;
  import msk_pkg::*;

  localparam int unsigned WORD_W = APB_ADDR_W - 2;

  // Word address of an APB read in the telemetry space, one start per access
  logic start;
  logic [WORD_W-1:0] word;

  // Read data, a fixed number of cycles after start
  logic valid;
  logic [APB_DATA_W-1:0] rdata;

  modport regs(output start, output word, input valid, input rdata);

  modport tel(input start, input word, output valid, output rdata);
endinterface
