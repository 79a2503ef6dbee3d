// Regulator models

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_vreg
  import msk_pkg::*;
  import msk_tb_pkg::*;
#(
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic [NUM_RAILS*VCODE_W-1:0] vreg_code,
    input logic [NUM_RAILS-1:0] vreg_req,
    output logic [NUM_RAILS-1:0] vreg_ack
);

  typedef enum int {
    IDLE,
    TAKING,
    ACKED,
    DROPPING
  } state_e;

  // Settings, changed by the tests
  dev_mode_e mode[NUM_RAILS];
  int unsigned ack_latency[NUM_RAILS];
  int unsigned slew_q8;

  // State, never reset with the block
  state_e state[NUM_RAILS];
  int unsigned count[NUM_RAILS];
  int unsigned latched_code[NUM_RAILS];
  int unsigned target_code[NUM_RAILS];
  longint unsigned voltage_q8[NUM_RAILS];
  int unsigned voltage[NUM_RAILS];
  longint unsigned acks[NUM_RAILS];
  logic req_seen[NUM_RAILS];

  initial begin
    slew_q8  = VREG_SLEW_Q8;
    vreg_ack = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      mode[r] = DEV_NORMAL;
      ack_latency[r] = VREG_ACK_LATENCY;
      state[r] = IDLE;
      count[r] = 0;
      req_seen[r] = 1'b0;
      acks[r] = 0;
      set_voltage(r, level_vmin(TOP_LEVEL));
    end
  end

  // Place a rail at a code at once
  function automatic void set_voltage(int unsigned rail, int unsigned code);
    latched_code[rail] = code;
    target_code[rail] = code;
    voltage_q8[rail] = longint'(code * VRAIL_PER_VCODE) << 8;
    voltage[rail] = code * VRAIL_PER_VCODE;
  endfunction

  // Tell whether a rail has reached its target
  function automatic bit settled(int unsigned rail);
    return voltage_q8[rail] == (longint'(target_code[rail] * VRAIL_PER_VCODE) << 8);
  endfunction

  // Step every rail once per cycle
  always @(negedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      step_slew(r);
      step_handshake(r);
    end
  end

  // Move the output toward the target at the slew rate
  function automatic void step_slew(int unsigned rail);
    longint unsigned goal;
    goal = longint'(target_code[rail] * VRAIL_PER_VCODE) << 8;
    if (voltage_q8[rail] < goal) begin
      voltage_q8[rail] = (goal - voltage_q8[rail] > slew_q8) ? voltage_q8[rail] + slew_q8 : goal;
    end else if (voltage_q8[rail] > goal) begin
      voltage_q8[rail] = (voltage_q8[rail] - goal > slew_q8) ? voltage_q8[rail] - slew_q8 : goal;
    end
    voltage[rail] = int'(voltage_q8[rail] >> 8);
  endfunction

  // Tell whether a rail has taken a request and not yet acknowledged it
  function automatic bit taking(int unsigned rail);
    return state[rail] == TAKING;
  endfunction

  // Finish the request in progress a number of cycles from now, as a device that a reset of the
  // block cut off still does
  function automatic void finish_in(int unsigned rail, int unsigned cycles);
    if (state[rail] == TAKING) count[rail] = (cycles == 0) ? 1 : cycles;
    else report_error($sformatf("vreg %0d: no request in progress to finish late", rail));
  endfunction

  // Run the four-phase handshake of one rail
  function automatic void step_handshake(int unsigned rail);
    logic req;
    req = vreg_req[rail];

    // A stuck acknowledge stays high until the mode changes, then returns to a normal drop
    if (mode[rail] == DEV_STUCK_ACK) begin
      vreg_ack[rail] = 1'b1;
      state[rail] = ACKED;
      req_seen[rail] = req;
      return;
    end
    case (state[rail])
      IDLE: begin
        if (req && !req_seen[rail]) begin
          latched_code[rail] = vreg_code[rail*VCODE_W+:VCODE_W];
          state[rail] = TAKING;
          case (mode[rail])
            DEV_LATE_ACK: count[rail] = LATE_ACK_DELAY;
            default: count[rail] = ack_latency[rail];
          endcase
        end else if (mode[rail] == DEV_STRAY_ACK && !req) begin
          vreg_ack[rail] = 1'b1;
          count[rail] = VREG_DROP_LATENCY + 2;
          state[rail] = DROPPING;
          mode[rail] = DEV_NORMAL;
        end
      end
      TAKING: begin
        if (mode[rail] != DEV_NEVER_ACK) begin
          if (count[rail] > 0) count[rail]--;
          if (count[rail] == 0) begin
            target_code[rail] = latched_code[rail];
            vreg_ack[rail] = 1'b1;
            acks[rail]++;
            state[rail] = ACKED;
          end
        end else if (!req) begin
          state[rail] = IDLE;
        end
      end
      ACKED: begin
        if (!req) begin
          count[rail] = VREG_DROP_LATENCY;
          state[rail] = DROPPING;
        end
      end
      DROPPING: begin
        if (count[rail] > 0) count[rail]--;
        if (count[rail] == 0) begin
          vreg_ack[rail] = 1'b0;
          state[rail] = IDLE;
        end
      end
      default: state[rail] = IDLE;
    endcase
    req_seen[rail] = req && state[rail] != IDLE;
  endfunction

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
