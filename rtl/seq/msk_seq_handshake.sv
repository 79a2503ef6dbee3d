// Four-phase request channel with timeout and restart guard

module msk_seq_handshake
  import msk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   issue,
    input logic   busy,
    input timer_t timeout,
    input logic   fault_clr,
    input logic   ack,

    output logic req,
    output logic ready,
    output logic idle,
    output logic start,
    output logic done,
    output logic expire,
    output logic reissue,
    output logic fault,
    output logic timeout_fault,
    output logic stray_fault
);

  typedef enum logic [2:0] {
    HS_IDLE,
    HS_REQ,
    HS_RETURN,
    HS_GUARD,
    HS_GUARD_HELD
  } hs_state_e;

  hs_state_e hs_state;
  timer_t age;
  logic ack_q;
  logic requested;

  logic ack_rise;
  logic ack_change;
  logic expired;
  logic guard_expired;
  logic open;
  logic timeout_set;
  logic stray_set;

  assign fault = timeout_fault | stray_fault;
  assign ack_rise = ack & ~ack_q;
  assign ack_change = ack ^ ack_q;
  assign expired = (age >= timeout);

  // The guard counts the cycles of the acknowledge's present level, this cycle included
  assign guard_expired = ack_change ? (timeout <= timer_t'(1)) : expired;

  assign open = (hs_state == HS_IDLE) & ~busy;
  assign idle = open & ~reissue;
  assign ready = idle & ~ack;
  assign start = open & ~ack & (reissue | issue);
  assign done = (hs_state == HS_REQ) & ack;
  assign expire = (hs_state == HS_REQ) & ~ack & expired;

  // Fault events
  always_comb begin
    timeout_set = 1'b0;
    stray_set   = 1'b0;
    if (expire) timeout_set = 1'b1;
    if ((hs_state == HS_RETURN) && ack && expired) timeout_set = 1'b1;
    if ((hs_state == HS_GUARD) && ack && guard_expired) timeout_set = 1'b1;
    if (((hs_state == HS_IDLE) || (hs_state == HS_RETURN)) && ack_rise) stray_set = 1'b1;
  end

  // Handshake state
  always_ff @(posedge clk) begin
    // Leave reset in the guard, so a device that finishes a request the reset cut short is
    // waited out before the first request
    if (!rst_n) begin
      hs_state <= HS_GUARD;
      age <= timer_t'(1);
      req <= 1'b0;
      requested <= 1'b0;
    end else begin
      case (hs_state)
        // Both ways out of idle start the count at 1, and idle does not read it, so it is
        // loaded in every idle cycle. This keeps the late issue out of the counter's enable.
        HS_IDLE: begin
          age <= timer_t'(1);
          if (start) begin
            hs_state <= HS_REQ;
            req <= 1'b1;
            requested <= 1'b1;
          end else if (ack && fault_clr) begin
            // Restart the return-phase timeout, so an acknowledge still high faults again
            hs_state <= HS_RETURN;
          end
        end

        HS_REQ: begin
          if (ack) begin
            hs_state <= HS_RETURN;
            age <= timer_t'(1);
            req <= 1'b0;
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

        // Wait for the acknowledge to stay low for a full timeout, restarting at every change
        HS_GUARD: begin
          if (ack && guard_expired) hs_state <= HS_GUARD_HELD;
          else if (!ack && guard_expired) hs_state <= HS_IDLE;
          else if (ack_change) age <= timer_t'(2);
          else age <= age + timer_t'(1);
        end

        // Faulted with the acknowledge high. A clear restarts the guard as if it had just risen.
        HS_GUARD_HELD: begin
          if (!ack) begin
            hs_state <= HS_GUARD;
            age <= timer_t'(2);
          end else if (fault_clr) begin
            hs_state <= HS_GUARD;
            age <= timer_t'(1);
          end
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
