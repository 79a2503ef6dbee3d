// Regulator or clock-generator model

module msk_seq_tb_device #(
    parameter bit REGULATOR = 1'b1
) (
    input logic clk,

    // Four-phase port
    input logic req,
    input logic [7:0] code,
    output logic ack,

    // Behaviour
    input int mode,
    input int latency,
    input int hold,
    input logic [11:0] slew_step,
    input logic preset,
    input logic [7:0] preset_code,
    input logic stray,

    // Device state: the code in force and, for a regulator, the output in UQ16.8 rail codes
    output logic [7:0] taken,
    output int unsigned voltage
);

  localparam int MODE_NORMAL = 0;
  localparam int MODE_NEVER = 1;
  localparam int MODE_LATE = 2;
  localparam int MODE_STICKY = 3;

  typedef enum int {
    DEV_IDLE,
    DEV_BUSY,
    DEV_ACKED,
    DEV_HOLD,
    DEV_STRAY
  } dev_state_e;

  dev_state_e state = DEV_IDLE;
  int count = 0;
  logic [7:0] latched = '0;

  initial begin
    ack = 1'b0;
    taken = '0;
    voltage = 0;
  end

  // Take commands, acknowledge and slew
  always @(posedge clk) begin
    if (preset) begin
      state <= DEV_IDLE;
      ack <= 1'b0;
      taken <= preset_code;
      voltage <= int'(preset_code) * 51200;
    end else begin
      case (state)
        DEV_IDLE: begin
          if (req) begin
            latched <= code;
            count   <= 1;
            state   <= DEV_BUSY;
          end else if (stray) begin
            ack   <= 1'b1;
            count <= 0;
            state <= DEV_STRAY;
          end
        end

        DEV_BUSY: begin
          count <= count + 1;
          if (mode == MODE_NEVER) begin
            if (!req) state <= DEV_IDLE;
          end else if (!req && (mode == MODE_NORMAL)) begin
            state <= DEV_IDLE;
          end else if (count >= latency) begin
            taken <= latched;
            ack   <= 1'b1;
            state <= DEV_ACKED;
          end
        end

        DEV_ACKED: begin
          if (!req && (mode == MODE_STICKY)) begin
            count <= 1;
            state <= DEV_HOLD;
          end else if (!req) begin
            ack   <= 1'b0;
            state <= DEV_IDLE;
          end
        end

        // Keep the acknowledge high after the request has dropped
        DEV_HOLD: begin
          count <= count + 1;
          if (count >= hold) begin
            ack   <= 1'b0;
            state <= DEV_IDLE;
          end
        end

        DEV_STRAY: begin
          count <= count + 1;
          if (count >= 2) begin
            ack   <= 1'b0;
            state <= DEV_IDLE;
          end
        end

        default: state <= DEV_IDLE;
      endcase

      // Slew at exactly the programmed rate, the slowest the sequencer allows
      if (REGULATOR) begin
        if (voltage < int'(taken) * 51200) begin
          voltage <= (voltage + int'(slew_step) > int'(taken) * 51200) ? int'(taken) * 51200
              : voltage + int'(slew_step);
        end else if (voltage > int'(taken) * 51200) begin
          voltage <= (voltage < int'(taken) * 51200 + int'(slew_step)) ? int'(taken) * 51200
              : voltage - int'(slew_step);
        end
      end
    end
  end

endmodule
