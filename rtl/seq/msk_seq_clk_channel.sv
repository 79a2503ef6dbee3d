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

  typedef enum logic [1:0] {
    HS_IDLE,
    HS_REQ,
    HS_RETURN
  } hs_state_e;

  hs_state_e hs_state;
  timer_t age;
  logic ack_q;
  logic requested;
  logic reissue;

  logic fault;
  logic ack_rise;
  logic expired;
  logic start;
  logic timeout_set;
  logic stray_set;

  assign fault = timeout_fault | stray_fault;
  assign ack_rise = ack & ~ack_q;
  assign expired = (age >= timeout);
  assign ready = (hs_state == HS_IDLE) & ~ack & ~reissue;
  assign start = (hs_state == HS_IDLE) & ~ack & (reissue | issue);

  // Fault events
  always_comb begin
    timeout_set = 1'b0;
    stray_set   = 1'b0;
    if ((hs_state == HS_REQ) && !ack && expired) timeout_set = 1'b1;
    if ((hs_state == HS_RETURN) && ack && expired) timeout_set = 1'b1;
    if ((hs_state != HS_REQ) && ack_rise) stray_set = 1'b1;
  end

  // Handshake and tracking
  always_ff @(posedge clk) begin
    // Leave reset in the return phase, so an acknowledge still high runs its timeout
    if (!rst_n) begin
      hs_state <= HS_RETURN;
      age <= timer_t'(1);
      req <= 1'b0;
      code <= '0;
      level <= level_t'(TOP_LEVEL);
      last_req <= level_t'(TOP_LEVEL);
      ceiling <= level_t'(TOP_LEVEL);
      requested <= 1'b0;
    end else begin
      case (hs_state)
        HS_IDLE: begin
          if (start) begin
            hs_state <= HS_REQ;
            age <= timer_t'(1);
            req <= 1'b1;
            requested <= 1'b1;

            // A re-issue repeats the last request and keeps its code
            if (!reissue) begin
              code <= issue_code;
              last_req <= issue_level;
              if (issue_level > ceiling) ceiling <= issue_level;
            end
          end else if (ack && fault_clr) begin
            // Restart the return-phase timeout, so an acknowledge still high faults again
            hs_state <= HS_RETURN;
            age <= timer_t'(1);
          end
        end

        HS_REQ: begin
          if (ack) begin
            hs_state <= HS_RETURN;
            age <= timer_t'(1);
            req <= 1'b0;
            level <= last_req;
            if (!fault) ceiling <= last_req;
          end else if (expired) begin
            hs_state <= HS_IDLE;
            req <= 1'b0;
          end else begin
            age <= age + timer_t'(1);
          end
        end

        HS_RETURN: begin
          if (!ack || expired) hs_state <= HS_IDLE;
          else age <= age + timer_t'(1);
        end

        default: hs_state <= HS_IDLE;
      endcase
    end
  end

  // Sticky faults and re-issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b1;
      timeout_fault <= 1'b0;
      stray_fault <= 1'b0;
      reissue <= 1'b0;
    end else begin
      ack_q <= ack;
      timeout_fault <= timeout_set | (timeout_fault & ~fault_clr);
      stray_fault <= stray_set | (stray_fault & ~fault_clr);

      if (timeout_set || stray_set) reissue <= 1'b0;
      else if (fault && fault_clr && requested) reissue <= 1'b1;
      else if (start) reissue <= 1'b0;
    end
  end

endmodule
