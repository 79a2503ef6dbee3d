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
  localparam vcode_t TOP_VCODE = '1;

  typedef enum logic [2:0] {
    WAIT_IDLE,
    WAIT_DIST,
    WAIT_LOAD,
    WAIT_SLEW,
    WAIT_SETTLE
  } wait_state_e;

  wait_state_e wait_state;
  timer_t settle_count;
  logic known;
  logic clean;
  vcode_t vhigh;

  // Handshake
  logic slewing;
  logic start;
  logic done;
  logic expire;
  logic reissue;
  logic fault;
  vcode_t start_code;

  // Slew model
  vcode_t pend_target;
  vcode_t pend_start;
  logic pend_up;
  vcode_t distance;
  vcode_t distance_next;
  logic [VCODE_W+1:0] distance_x3;
  vcode_t model_target;
  vrail_t model_volt;
  vrail_t vhigh_volt;
  logic model_up;
  logic [REM_W-1:0] rem;

  slew_t step;
  logic [SLEW_W:0] rem_low_diff;
  logic [REM_W-SLEW_W-1:0] rem_high_less;
  logic rem_high_zero;
  logic [REM_W-1:0] rem_next;

  msk_seq_handshake u_handshake (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .busy(slewing),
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

  assign slewing = (wait_state != WAIT_IDLE);
  assign start_code = reissue ? setpoint : issue_code;
  assign distance_next = pend_up ? (pend_target - pend_start) : (pend_start - pend_target);

  // Treat a zero slew step as the smallest step so the wait stays bounded
  assign step = (slew_step == '0) ? SLEW_W'(1) : slew_step;

  // Subtract the step from the low bits only, and let their borrow pick the upper bits or the
  // upper bits less one, both taken from the register. A borrow out of a zero upper part
  // clamps the remainder at 0.
  assign rem_low_diff = {1'b0, rem[SLEW_W-1:0]} - {1'b0, step};
  assign rem_high_less = rem[REM_W-1:SLEW_W] - 1'b1;
  assign rem_high_zero = (rem[REM_W-1:SLEW_W] == '0);

  always_comb begin
    if (!rem_low_diff[SLEW_W]) begin
      rem_next = {rem[REM_W-1:SLEW_W], rem_low_diff[SLEW_W-1:0]};
    end else if (rem_high_zero) begin
      rem_next = '0;
    end else begin
      rem_next = {rem_high_less, rem_low_diff[SLEW_W-1:0]};
    end
  end

  // Bounds
  // vhigh resets to the top code, because the regulator may hold any code until the first
  // clean handshake.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setpoint <= '0;
      vfloor <= '0;
      vhigh <= TOP_VCODE;
      known <= 1'b0;
      clean <= 1'b0;
      pend_target <= '0;
      pend_start <= '0;
      pend_up <= 1'b0;
    end else begin
      if (start) begin
        setpoint <= start_code;
        if (start_code < vfloor) vfloor <= start_code;
        if (start_code > vhigh) vhigh <= start_code;
      end

      if (done) begin
        clean <= ~fault;
        pend_target <= setpoint;
        pend_up <= (setpoint > vfloor);
        pend_start <= (setpoint > vfloor) ? vfloor : vhigh;
      end

      if (expire) known <= 1'b0;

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
      distance_x3 <= '0;
      model_target <= '0;
      model_volt <= '0;
      model_up <= 1'b0;
      rem <= '0;
      settle_count <= '0;
    end else begin
      case (wait_state)
        WAIT_IDLE: begin
          if (done) wait_state <= WAIT_DIST;
        end

        // Triple the distance here, so the load below is a single add
        WAIT_DIST: begin
          distance <= distance_next;
          distance_x3 <= {2'b00, distance_next} + {1'b0, distance_next, 1'b0};
          wait_state <= WAIT_LOAD;
        end

        // Load 51200 x distance, the distance in rail codes with eight fraction bits
        WAIT_LOAD: begin
          model_target <= pend_target;
          model_volt <= (VRAIL_W'(pend_target) << 7) + (VRAIL_W'(pend_target) << 6)
              + (VRAIL_W'(pend_target) << 3);
          model_up <= pend_up;
          rem <= (REM_W'(distance_x3) << 14) + (REM_W'(distance) << 11);
          wait_state <= WAIT_SLEW;
        end

        WAIT_SLEW: begin
          rem <= rem_next;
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

  assign vhigh_volt = (VRAIL_W'(vhigh) << 7) + (VRAIL_W'(vhigh) << 6) + (VRAIL_W'(vhigh) << 3);

  // Voltage in force
  // Load the top regulator code in reset cycles too, where vhigh already reads it. The table's
  // top voltage resets to 0 and may not be written yet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vforce <= vrail_t'(VRAIL_PER_VCODE * 255);
    end else if (!known) begin
      vforce <= vhigh_volt;
    end else if (model_up) begin
      vforce <= model_volt - rem[REM_W-1:SLEW_FRAC];
    end else begin
      vforce <= model_volt + rem[REM_W-1:SLEW_FRAC];
    end
  end

endmodule
