// Clock-generator models

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_clkgen
  import msk_pkg::*;
  import msk_tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code,
    input logic [NUM_CORES-1:0] clkgen_req,
    output logic [NUM_CORES-1:0] clkgen_ack
);

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;

  typedef enum int {
    IDLE,
    RELOCKING,
    ACKED,
    DROPPING
  } state_e;

  // Settings, changed by the tests
  dev_mode_e mode[NUM_CORES];
  int unsigned relock[NUM_CORES];

  // State, never reset with the block
  state_e state[NUM_CORES];
  int unsigned count[NUM_CORES];
  int unsigned latched_code[NUM_CORES];
  int unsigned level[NUM_CORES];
  longint unsigned acks[NUM_CORES];
  longint unsigned raises[NUM_CORES];
  longint unsigned last_raise_cycle[NUM_CORES];
  int unsigned bad_codes;
  longint unsigned cycle;

  initial begin
    clkgen_ack = '0;
    bad_codes = 0;
    cycle = 0;
    for (int c = 0; c < core_count; c++) begin
      mode[c] = DEV_NORMAL;
      relock[c] = CLKGEN_RELOCK;
      state[c] = IDLE;
      count[c] = 0;
      level[c] = 0;
      acks[c] = 0;
      raises[c] = 0;
      last_raise_cycle[c] = 0;
      latched_code[c] = level_clk_code(0);
    end
  end

  always @(negedge clk) begin
    cycle++;
    for (int c = 0; c < core_count; c++) step_handshake(c);
  end

  // Run the four-phase handshake of one core
  function automatic void step_handshake(int unsigned core);
    logic req;
    int   new_level;
    req = clkgen_req[core];

    // A stuck acknowledge stays high until the mode changes, then returns to a normal drop
    if (mode[core] == DEV_STUCK_ACK) begin
      clkgen_ack[core] = 1'b1;
      state[core] = ACKED;
      return;
    end
    case (state[core])
      IDLE: begin
        if (req) begin
          latched_code[core] = clkgen_code[core*CLK_CODE_W+:CLK_CODE_W];
          state[core] = RELOCKING;
          count[core] = (mode[core] == DEV_LATE_ACK) ? LATE_ACK_DELAY : relock[core];
        end else if (mode[core] == DEV_STRAY_ACK) begin
          clkgen_ack[core] = 1'b1;
          count[core] = CLKGEN_DROP_LATENCY + 2;
          state[core] = DROPPING;
          mode[core] = DEV_NORMAL;
        end
      end
      RELOCKING: begin
        if (mode[core] == DEV_NEVER_ACK) begin
          if (!req) state[core] = IDLE;
        end else begin
          if (count[core] > 0) count[core]--;
          if (count[core] == 0) begin
            new_level = clk_code_level(latched_code[core]);
            if (new_level < 0) begin
              bad_codes++;
              report_error($sformatf(
                           "clkgen %0d: code 0x%02h is in no table row", core, latched_code[core]));
            end else begin
              if (new_level > int'(level[core])) begin
                raises[core]++;
                last_raise_cycle[core] = cycle;
              end
              level[core] = new_level;
            end
            clkgen_ack[core] = 1'b1;
            acks[core]++;
            state[core] = ACKED;
          end
        end
      end
      ACKED: begin
        if (!req) begin
          count[core] = CLKGEN_DROP_LATENCY;
          state[core] = DROPPING;
        end
      end
      DROPPING: begin
        if (count[core] > 0) count[core]--;
        if (count[core] == 0) begin
          clkgen_ack[core] = 1'b0;
          state[core] = IDLE;
        end
      end
      default: state[core] = IDLE;
    endcase
  endfunction

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
