// Register block APB4 slave

module msk_regs_apb
  import msk_pkg::*;
#(
    parameter int unsigned WORD_W = APB_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    // A transfer is captured on its first selected cycle, so PENABLE is not needed.
    // This also covers an access phase that begins in the first cycle after reset.
    // verilator lint_off UNUSEDSIGNAL
    input logic penable,
    // verilator lint_on UNUSEDSIGNAL
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    // Only the privileged bit of PPROT is checked
    // verilator lint_off UNUSEDSIGNAL
    input logic [2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // Setup-cycle lookup
    output logic [WORD_W-1:0] lookup_word,
    output logic [APB_DATA_W-1:0] lookup_wdata,
    output logic [APB_DATA_W-1:0] lookup_mask,
    input logic lookup_hit,
    input logic lookup_writable,
    input logic lookup_refused,
    input logic lookup_loop_refused,
    input logic lookup_slow,
    input logic [APB_DATA_W-1:0] lookup_rdata,

    // Write commit
    output logic write_valid,
    output logic [WORD_W-1:0] write_word,
    output logic [APB_DATA_W-1:0] write_data,
    output logic [APB_DATA_W-1:0] write_mask,

    // Loop enable refused by the op-point table, in the completing cycle
    output logic loop_refused,

    // Observation read
    output logic obs_start,
    output logic [WORD_W-1:0] obs_word,
    input logic obs_valid,
    input logic [APB_DATA_W-1:0] obs_rdata
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_OBS,
    APB_RESP
  } apb_state_e;

  apb_state_e state_q;
  logic ready_q;
  logic error_q;
  logic [APB_DATA_W-1:0] rdata_q;
  logic commit_q;
  logic loop_refused_q;
  logic obs_start_q;
  logic [WORD_W-1:0] word_q;
  logic [APB_DATA_W-1:0] data_q;
  logic [APB_DATA_W-1:0] mask_q;

  logic capture;
  logic aligned;
  logic access_error;
  logic obs_read;
  logic [APB_DATA_W-1:0] read_data;

  // Expand strobes
  always_comb begin
    for (int unsigned lane = 0; lane < APB_STRB_W; lane++) begin
      lookup_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end

  assign lookup_word = paddr[APB_ADDR_W-1:2];
  assign lookup_wdata = pwdata;

  // Decide the response in the setup cycle
  assign capture = psel && (state_q == APB_IDLE);
  assign aligned = paddr[1:0] == 2'b00;
  assign access_error = !aligned || !lookup_hit ||
      (pwrite && (!lookup_writable || !pprot[0] || lookup_refused));

  // Every slow source hits, so a slow read is never refused
  assign obs_read = aligned && !pwrite && lookup_slow;

  // Take the read data past the hit check, because the lookup returns zero
  // wherever no register hits. The late hit then sets PSLVERR only.
  assign read_data = (pwrite || !aligned) ? '0 : lookup_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= APB_IDLE;
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
      commit_q <= 1'b0;
      loop_refused_q <= 1'b0;
      obs_start_q <= 1'b0;
      word_q <= '0;
      data_q <= '0;
      mask_q <= '0;
    end else begin
      obs_start_q <= 1'b0;
      case (state_q)
        APB_IDLE: begin
          if (capture) begin
            word_q <= lookup_word;
            data_q <= pwdata;
            mask_q <= lookup_mask;
            if (obs_read) begin
              state_q <= APB_OBS;
              obs_start_q <= 1'b1;
            end else begin
              state_q <= APB_RESP;
              ready_q <= 1'b1;
              error_q <= access_error;
              rdata_q <= read_data;
              commit_q <= pwrite && !access_error;
              loop_refused_q <= pwrite && pprot[0] && aligned && lookup_loop_refused;
            end
          end
        end
        APB_OBS: begin
          if (obs_valid) begin
            state_q <= APB_RESP;
            ready_q <= 1'b1;
            error_q <= 1'b0;
            rdata_q <= obs_rdata;
          end
        end
        APB_RESP: begin
          state_q <= APB_IDLE;
          ready_q <= 1'b0;
          error_q <= 1'b0;
          commit_q <= 1'b0;
          loop_refused_q <= 1'b0;
        end
        default: state_q <= APB_IDLE;
      endcase
    end
  end

  // Hold the response off in the first cycle of reset, before the flops clear
  assign pready = ready_q && rst_n;
  assign pslverr = error_q && rst_n;
  assign prdata = rdata_q;

  assign write_valid = commit_q && rst_n;
  assign write_word = word_q;
  assign write_data = data_q;
  assign write_mask = mask_q;
  assign loop_refused = loop_refused_q && rst_n;

  assign obs_start = obs_start_q;
  assign obs_word = word_q;

endmodule
