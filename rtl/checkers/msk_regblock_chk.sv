// Register block checker

module msk_regblock_chk
  import msk_pkg::*;
  import msk_regmap_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned IRQ_W = 14
) (
    input logic clk,
    input logic rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic loop_en,
    input logic loop_started,
    input policy_e policy,
    input logic op_table_ok,
    input logic [NUM_LEVELS-1:0] op_clk_written,
    input logic [NUM_LEVELS-1:0] op_vmin_written,
    input logic [NUM_LEVELS-1:1] op_rising,
    input logic loop_refused,
    input clk_code_t [NUM_LEVELS-1:0] op_clk_code,
    input vcode_t [NUM_LEVELS-1:0] op_vmin,
    input logic window_close,
    input logic swap_pending,
    input logic active_bank,
    input logic [NUM_CORES-1:0] trip,
    input logic [NUM_CORES-1:0] trip_set,
    input logic [NUM_RAILS-1:0] rail_floored,
    input logic [NUM_RAILS-1:0] rail_floored_set,
    input logic write_valid,
    input logic [APB_ADDR_W-3:0] write_word,
    input logic [1:0] write_data_low,
    input logic [1:0] write_mask_low,
    input logic rm_apply,
    input logic tel_snapshot
);

  localparam logic [APB_ADDR_W-3:0] W_RM_CTRL = (APB_ADDR_W - 2)'(ADDR_RM_CTRL >> 2);
  localparam logic [APB_ADDR_W-3:0] W_TEL_CTRL = (APB_ADDR_W - 2)'(ADDR_TEL_CTRL >> 2);
  localparam int unsigned IRQ_LOOP_REFUSED = 13;

  // Compare every adjacent pair of the table as it stands
  logic [NUM_LEVELS-1:1] table_rising;

  always_comb begin
    for (int unsigned level = 1; level < NUM_LEVELS; level++) begin
      table_rising[level] = (op_clk_code[level] >= op_clk_code[level-1]) &&
          (op_vmin[level] >= op_vmin[level-1]);
    end
  end

  // Track the cycle after reset and the access cycles of a transfer
  // A transfer whose access phase falls in the first cycle after reset takes
  // that cycle as its setup phase, so waits are counted only once armed_q is set.
  logic armed_q;
  logic [3:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      wait_q  <= '0;
    end else begin
      armed_q <= 1'b1;
      if (armed_q && psel && penable && !pready) begin
        wait_q <= wait_q + 4'd1;
      end else if (pready) begin
        wait_q <= '0;
      end
    end
  end

  // Reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq);

  // APB master rules
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed_q && psel && !penable |=> psel && penable);
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed_q && psel && penable && !pready |=>
      psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // APB slave rules
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= 4'(TEL_WAIT_STATES_MAX));
  a_write_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> pready && pwrite && !pslverr);

  // Loop lock
  a_started_stays :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $past(
      loop_started
  ) |-> loop_started);
  a_enable_means_started :
  assert property (@(posedge clk) disable iff (!rst_n) loop_en |-> loop_started);
  a_policy_defined :
  assert property (@(posedge clk) disable iff (!rst_n) policy <= POLICY_HYBRID);
  a_start_with_good_table :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $rose(
      loop_started
  ) |-> op_table_ok);
  a_loop_off_with_bad_table :
  assert property (@(posedge clk) disable iff (!rst_n) !op_table_ok |-> !loop_en);
  a_loop_on_after_good_table :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $rose(
      loop_en
  ) |-> $past(
      op_table_ok
  ));
  a_table_ok_when_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_table_ok == ((&op_clk_written) && (&op_vmin_written) && (table_rising == '1)));
  a_rising_follows_table :
  assert property (@(posedge clk) disable iff (!rst_n) op_rising == table_rising);
  a_refusal_commits_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) loop_refused |-> pslverr && !write_valid);
  a_refusal_leaves_loop_off :
  assert property (@(posedge clk) disable iff (!rst_n) loop_refused |=> $stable(
      loop_en
  ) && $stable(
      loop_started
  ));
  a_refusal_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) loop_refused |=> irq_status[IRQ_LOOP_REFUSED]);
  a_table_locked :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $past(
      loop_started
  ) |-> $stable(
      op_clk_code
  ) && $stable(
      op_vmin
  ));

  // Bank swap only on a window close
  a_bank_flips_on_close :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && (active_bank != $past(
      active_bank
  )) |-> $past(
      window_close
  ) && $past(
      swap_pending
  ) || $past(
      window_close
  ) && $past(
      write_valid
  ));
  a_pending_clears_on_close :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $fell(
      swap_pending
  ) |-> $past(
      window_close
  ) && (active_bank != $past(
      active_bank
  )));

  // Sticky bits, a set wins over a clear
  a_trip_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $past(
      rst_n
  ) |-> ($past(
      trip_set
  ) & ~trip) == '0);
  a_trip_clears_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $past(
      rst_n
  ) && (($past(
      trip
  ) & ~trip) != '0) |-> $past(
      write_valid
  ));
  a_rail_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $past(
      rst_n
  ) |-> ($past(
      rail_floored_set
  ) & ~rail_floored) == '0);
  a_rail_clears_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $past(
      rst_n
  ) && (($past(
      rail_floored
  ) & ~rail_floored) != '0) |-> $past(
      write_valid
  ));

  // Apply and snapshot pulse once, on a completed write of their own bit
  a_apply_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    rm_apply |-> write_valid && (write_word == W_RM_CTRL) && write_mask_low[1] && write_data_low[1]);
  a_apply_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && (write_word == W_RM_CTRL) && write_mask_low[1] && write_data_low[1] |-> rm_apply);
  a_apply_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rm_apply |=> !rm_apply);
  a_snapshot_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    tel_snapshot |-> write_valid && (write_word == W_TEL_CTRL) && write_mask_low[0] && write_data_low[0]);
  a_snapshot_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && (write_word == W_TEL_CTRL) && write_mask_low[0] && write_data_low[0] |-> tel_snapshot);
  a_snapshot_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tel_snapshot |=> !tel_snapshot);

  // Interrupt follows enabled status one cycle later
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && $past(
      rst_n
  ) |-> irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  )));

endmodule

bind msk_regblock msk_regblock_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_RAILS(NUM_RAILS)
) u_msk_regblock_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(u_status.irq_status),
    .irq_enable(u_status.irq_enable_q),
    .loop_en(u_config.loop_en_q),
    .loop_started(u_config.loop_started_q),
    .policy(u_config.policy_q),
    .op_table_ok(u_config.op_table_ok),
    .op_clk_written(u_config.op_clk_written_q),
    .op_vmin_written(u_config.op_vmin_written_q),
    .op_rising(u_config.op_rising_q),
    .loop_refused(loop_refused),
    .op_clk_code(u_config.op_clk_code_q),
    .op_vmin(u_config.op_vmin_q),
    .window_close(est.window_close),
    .swap_pending(u_tables.pending_q),
    .active_bank(u_tables.active_q),
    .trip(u_status.trip_q),
    .trip_set(status.trip_set),
    .rail_floored(u_status.rail_floored_q),
    .rail_floored_set(budget.rail_floored),
    .write_valid(write_valid),
    .write_word(write_word),
    .write_data_low(write_data[1:0]),
    .write_mask_low(write_mask[1:0]),
    .rm_apply(cfg.rm_apply),
    .tel_snapshot(cfg.tel_snapshot)
);
