// Clock-generator channel

module msk_seq_clk_channel
  import msk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic issue,
    input level_t issue_level,
    input clk_code_t issue_code,
    input timer_t timeout,
    input logic fault_clr,

    output logic req,
    output clk_code_t code,
    input logic ack,

    output logic   ready,
    output level_t level,
    output level_t last_req,
    output level_t ceiling,
    output logic   timeout_fault,
    output logic   stray_fault
);

  logic start;
  logic done;

  // Read by the regulator channel only
  // verilator lint_off UNUSEDSIGNAL
  logic idle;
  logic expire;
  // verilator lint_on UNUSEDSIGNAL

  logic reissue;
  logic fault;

  msk_seq_handshake u_handshake (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .busy(1'b0),
      .timeout(timeout),
      .fault_clr(fault_clr),
      .ack(ack),
      .req(req),
      .ready(ready),
      .idle(idle),
      .start(start),
      .done(done),
      .expire(expire),
      .reissue(reissue),
      .fault(fault),
      .timeout_fault(timeout_fault),
      .stray_fault(stray_fault)
  );

  // Code, levels and ceiling
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code <= '0;
      level <= level_t'(TOP_LEVEL);
      last_req <= level_t'(TOP_LEVEL);
      ceiling <= level_t'(TOP_LEVEL);
    end else begin
      // A re-issue repeats the last request and keeps its code
      if (start && !reissue) begin
        code <= issue_code;
        last_req <= issue_level;
        if (issue_level > ceiling) ceiling <= issue_level;
      end

      if (done) begin
        level <= last_req;
        if (!fault) ceiling <= last_req;
      end
    end
  end

endmodule
