// Port and safety checkers

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_checks
  import msk_pkg::*;
  import msk_tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic [NUM_RAILS*VCODE_W-1:0] vreg_code,
    input logic [NUM_RAILS-1:0] vreg_req,
    input logic [NUM_RAILS-1:0] vreg_ack,
    input logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code,
    input logic [NUM_CORES-1:0] clkgen_req,
    input logic [NUM_CORES-1:0] clkgen_ack,
    input logic [NUM_CORES-1:0] clk_stretch,
    input logic [NUM_CORES-1:0] issue_throttle,
    input logic [NUM_CORES-1:0] core_clk_en,
    input logic [NUM_CORES-1:0] core_iso,
    input logic [NUM_CORES-1:0] ret_save,
    input logic [NUM_CORES-1:0] ret_restore,
    input logic [NUM_CORES-1:0] pwr_sw_on,
    input logic [NUM_CORES-1:0] pwr_good,
    input int unsigned rail_voltage[NUM_RAILS],
    input int unsigned core_level[NUM_CORES]
);

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;

  // Failure counters read by the tests
  int unsigned safety_errors;
  int unsigned reset_errors;
  real worst_margin_mv;
  bit margin_seen;

  // Timeouts programmed by the test, in cycles
  int unsigned vreg_timeout;
  int unsigned clk_timeout;

  initial begin
    safety_errors = 0;
    reset_errors = 0;
    worst_margin_mv = 0.0;
    margin_seen = 1'b0;
    vreg_timeout = SEQ_VREG_TIMEOUT;
    clk_timeout = SEQ_CLK_TIMEOUT;
  end

  // Check every core against its rail, every cycle
  always @(posedge clk) begin
    int unsigned need;
    real margin;
    for (int c = 0; c < core_count; c++) begin
      need   = level_vmin(core_level[c]) * VRAIL_PER_VCODE;
      margin = (real'(rail_voltage[c/8]) - real'(need)) * 0.025;
      if (!margin_seen || margin < worst_margin_mv) begin
        worst_margin_mv = margin;
        margin_seen = 1'b1;
      end
      if (rail_voltage[c/8] < need) begin
        safety_errors++;
        if (safety_errors <= 10) begin
          report_error($sformatf(
                       "voltage safety: core %0d at level %0d needs %0d, rail %0d gives %0d (rail codes)",
                       c,
                       core_level[c],
                       need,
                       c / 8,
                       rail_voltage[c/8]
                       ));
        end
      end
    end
  end

  // Check the order of each rail's steps when a request is raised
  logic [NUM_RAILS-1:0] vreg_req_before;
  logic [NUM_CORES-1:0] clkgen_req_before;
  longint unsigned raises_checked;
  longint unsigned lowers_checked;
  longint unsigned requests_since_reset;

  initial begin
    raises_checked = 0;
    lowers_checked = 0;
    requests_since_reset = 0;
  end

  // Count request rises since the last reset
  always @(posedge clk) begin
    if (!rst_n) requests_since_reset <= 0;
    else if ((vreg_req & ~vreg_req_before) != '0 || (clkgen_req & ~clkgen_req_before) != '0) begin
      requests_since_reset <= requests_since_reset + 1;
    end
  end

  always @(posedge clk) begin
    int level;
    int unsigned code;
    int unsigned need;
    if (rst_n) begin
      for (int c = 0; c < core_count; c++) begin
        if (clkgen_req[c] && !clkgen_req_before[c]) begin
          level = clk_code_level(clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]);
          if (level > int'(core_level[c])) begin
            raises_checked++;
            need = level_vmin(level) * VRAIL_PER_VCODE;
            if (rail_voltage[c/8] < need) begin
              report_error($sformatf(
                           "order: core %0d raised to level %0d while rail %0d is at %0d of %0d rail codes",
                           c,
                           level,
                           c / 8,
                           rail_voltage[c/8],
                           need
                           ));
            end
          end
        end
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (vreg_req[r] && !vreg_req_before[r]) begin
          code = vreg_code[r*VCODE_W+:VCODE_W];
          if (code * VRAIL_PER_VCODE < rail_voltage[r]) lowers_checked++;
          for (int c = 8 * r; c < 8 * r + 8 && c < NUM_CORES; c++) begin
            level = int'(core_level[c]);
            if (clkgen_req[c]) begin
              if (clk_code_level(clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]) > level) begin
                level = clk_code_level(clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]);
              end
            end
            if (level_vmin(level) > code) begin
              report_error($sformatf(
                           "order: rail %0d sent code %0d while core %0d runs or moves at level %0d",
                           r,
                           code,
                           c,
                           level
                           ));
            end
          end
        end
      end
    end
    vreg_req_before   <= rst_n ? vreg_req : '0;
    clkgen_req_before <= rst_n ? clkgen_req : '0;
  end

  // Check the reset values of the outputs
  // A reset of the block alone keeps the switches, isolation and clock enables, which the idle
  // checker follows, and throttle, which the droop checker follows.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (pready || vreg_req != '0 || clkgen_req != '0 || ret_save != '0 || ret_restore != '0 ||
          clk_stretch != '0 || (!warm_rst && issue_throttle != '0) ||
          (!warm_rst && (core_clk_en != pwr_good || pwr_sw_on != pwr_good ||
                         core_iso != ~pwr_good))) begin
        reset_errors++;
        if (reset_errors <= 10) begin
          report_error($sformatf(
                       "reset: output active in reset (pready %b vreg_req %h clkgen_req %h stretch %h throttle %h)",
                       pready,
                       vreg_req,
                       clkgen_req,
                       clk_stretch,
                       issue_throttle
                       ));
        end
      end
    end
  end

  // Check the APB response rules
  always @(posedge clk) begin
    if (rst_n && pslverr && !(psel && penable && pready)) begin
      report_error($sformatf("apb: pslverr high outside the completing access cycle"));
    end
  end

  // Regulator handshakes
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vreg
    msk_tb_handshake_check #(
        .DEVICE("vreg"),
        .INDEX (r),
        .CODE_W(VCODE_W)
    ) u_check (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (vreg_req[r]),
        .ack    (vreg_ack[r]),
        .code   (vreg_code[r*VCODE_W+:VCODE_W]),
        .timeout(vreg_timeout)
    );
  end

  // Clock-generator handshakes
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_clkgen
    msk_tb_handshake_check #(
        .DEVICE("clkgen"),
        .INDEX (c),
        .CODE_W(CLK_CODE_W)
    ) u_check (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (clkgen_req[c]),
        .ack    (clkgen_ack[c]),
        .code   (clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]),
        .timeout(clk_timeout)
    );
  end

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
