// Regulator channel with slew model

module msk_seq_vreg_channel
  import msk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   issue,
    input vcode_t issue_code,
    input slew_t  slew_step,
    input timer_t settle,
    input timer_t timeout,
    input logic   fault_clr,

    output logic   req,
    output vcode_t setpoint,
    input  logic   ack,

    output logic   ready,
    output logic   idle,
    output vcode_t vfloor,
    output vrail_t vforce,
    output logic   timeout_fault,
    output logic   stray_fault
);

  localparam int unsigned REM_W = VRAIL_W + SLEW_FRAC;
  localparam vrail_t TOP_VRAIL = VRAIL_W'(255 * 200);

  typedef enum logic [1:0] {
    HS_IDLE,
    HS_REQ,
    HS_RETURN
  } hs_state_e;

  typedef enum logic [2:0] {
    WAIT_IDLE,
    WAIT_DIST,
    WAIT_LOAD,
    WAIT_SLEW,
    WAIT_SETTLE
  } wait_state_e;

  hs_state_e hs_state;
  wait_state_e wait_state;
  timer_t age;
  timer_t settle_count;
  logic ack_q;
  logic requested;
  logic reissue;
  logic known;
  logic clean;
  vcode_t vhigh;

  // Slew model
  vcode_t pend_target;
  vcode_t pend_start;
  logic pend_up;
  vcode_t distance;
  vcode_t model_target;
  logic model_up;
  logic [REM_W-1:0] rem;

  logic fault;
  logic ack_rise;
  logic expired;
  logic start;
  vcode_t start_code;
  logic timeout_set;
  logic stray_set;
  logic [REM_W-1:0] step;
  logic [REM_W:0] rem_diff;

  assign fault = timeout_fault | stray_fault;
  assign ack_rise = ack & ~ack_q;
  assign expired = (age >= timeout);
  assign idle = (hs_state == HS_IDLE) & (wait_state == WAIT_IDLE) & ~reissue;
  assign ready = idle & ~ack;
  assign start = (hs_state == HS_IDLE) & (wait_state == WAIT_IDLE) & ~ack & (reissue | issue);
  assign start_code = reissue ? setpoint : issue_code;

  // Treat a zero slew step as the smallest step so the wait stays bounded
  assign step = (slew_step == '0) ? REM_W'(1) : REM_W'(slew_step);
  assign rem_diff = {1'b0, rem} - {1'b0, step};

  // Fault events
  always_comb begin
    timeout_set = 1'b0;
    stray_set   = 1'b0;
    if ((hs_state == HS_REQ) && !ack && expired) timeout_set = 1'b1;
    if ((hs_state == HS_RETURN) && ack && expired) timeout_set = 1'b1;
    if ((hs_state != HS_REQ) && ack_rise) stray_set = 1'b1;
  end

  // Handshake and bounds
  always_ff @(posedge clk) begin
    // Leave reset in the return phase, so an acknowledge still high runs its timeout
    if (!rst_n) begin
      hs_state <= HS_RETURN;
      age <= timer_t'(1);
      req <= 1'b0;
      setpoint <= '0;
      vfloor <= '0;
      vhigh <= '0;
      known <= 1'b0;
      requested <= 1'b0;
      clean <= 1'b0;
      pend_target <= '0;
      pend_start <= '0;
      pend_up <= 1'b0;
    end else begin
      case (hs_state)
        HS_IDLE: begin
          if (start) begin
            hs_state <= HS_REQ;
            age <= timer_t'(1);
            req <= 1'b1;
            requested <= 1'b1;
            setpoint <= start_code;
            if (start_code < vfloor) vfloor <= start_code;
            if (!requested || (start_code > vhigh)) vhigh <= start_code;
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
            clean <= ~fault;
            pend_target <= setpoint;
            pend_up <= (setpoint > vfloor);
            pend_start <= (setpoint > vfloor) ? vfloor : vhigh;
          end else if (expired) begin
            hs_state <= HS_IDLE;
            req <= 1'b0;
            known <= 1'b0;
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

      // Narrow the bounds once the slew wait is over
      if ((wait_state == WAIT_SETTLE) && (settle_count >= settle) && clean) begin
        vfloor <= model_target;
        vhigh  <= model_target;
        known  <= 1'b1;
      end
    end
  end

  // Slew wait
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_state <= WAIT_IDLE;
      distance <= '0;
      model_target <= '0;
      model_up <= 1'b0;
      rem <= '0;
      settle_count <= '0;
    end else begin
      case (wait_state)
        WAIT_IDLE: begin
          if ((hs_state == HS_REQ) && ack) wait_state <= WAIT_DIST;
        end

        WAIT_DIST: begin
          distance   <= pend_up ? (pend_target - pend_start) : (pend_start - pend_target);
          wait_state <= WAIT_LOAD;
        end

        // Load 51200 x distance, the distance in rail codes with eight fraction bits
        WAIT_LOAD: begin
          model_target <= pend_target;
          model_up <= pend_up;
          rem <= (REM_W'(distance) << 15) + (REM_W'(distance) << 14) + (REM_W'(distance) << 11);
          wait_state <= WAIT_SLEW;
        end

        WAIT_SLEW: begin
          rem <= rem_diff[REM_W] ? '0 : rem_diff[REM_W-1:0];
          if (rem == '0) begin
            settle_count <= '0;
            wait_state   <= WAIT_SETTLE;
          end
        end

        WAIT_SETTLE: begin
          if (settle_count >= settle) wait_state <= WAIT_IDLE;
          else settle_count <= settle_count + timer_t'(1);
        end

        default: wait_state <= WAIT_IDLE;
      endcase
    end
  end

  // Voltage in force
  // Hold the top regulator code until the first request and load it in reset cycles too. The
  // table's top voltage resets to 0 and may not be written yet.
  always_ff @(posedge clk) begin
    if (!rst_n || !requested) begin
      vforce <= TOP_VRAIL;
    end else if (!known) begin
      vforce <= (VRAIL_W'(vhigh) << 7) + (VRAIL_W'(vhigh) << 6) + (VRAIL_W'(vhigh) << 3);
    end else if (model_up) begin
      vforce <= (VRAIL_W'(model_target) << 7) + (VRAIL_W'(model_target) << 6)
          + (VRAIL_W'(model_target) << 3) - rem[REM_W-1:SLEW_FRAC];
    end else begin
      vforce <= (VRAIL_W'(model_target) << 7) + (VRAIL_W'(model_target) << 6)
          + (VRAIL_W'(model_target) << 3) + rem[REM_W-1:SLEW_FRAC];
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
