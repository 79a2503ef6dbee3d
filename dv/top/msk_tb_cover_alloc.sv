// Allocator cover points

module msk_tb_cover_alloc
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic publish,
    input policy_e policy,
    input limit_e reason[NUM_CORES],
    input logic pkg_floored,
    input logic rail_floored,
    input logic thermal_floored
);

  logic at_floor;

  // Find a core allocated its floor
  always_comb begin
    at_floor = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (reason[c] == LIMIT_FLOOR) at_floor = 1'b1;
    end
  end

  // Allocation under every policy
  c_policy_equal :
  cover property (@(posedge clk) disable iff (!rst_n) publish && policy == POLICY_EQUAL);
  c_policy_priority :
  cover property (@(posedge clk) disable iff (!rst_n) publish && policy == POLICY_PRIORITY);
  c_policy_power :
  cover property (@(posedge clk) disable iff (!rst_n) publish && policy == POLICY_POWER);
  c_policy_gradient :
  cover property (@(posedge clk) disable iff (!rst_n) publish && policy == POLICY_GRADIENT);
  c_policy_demand :
  cover property (@(posedge clk) disable iff (!rst_n) publish && policy == POLICY_DEMAND);
  c_policy_hybrid :
  cover property (@(posedge clk) disable iff (!rst_n) publish && policy == POLICY_HYBRID);

  // Floors and floored flags
  c_floor_reason :
  cover property (@(posedge clk) disable iff (!rst_n) publish && at_floor);
  c_floored_package :
  cover property (@(posedge clk) disable iff (!rst_n) publish && pkg_floored);
  c_floored_rail :
  cover property (@(posedge clk) disable iff (!rst_n) publish && rail_floored);
  c_floored_thermal :
  cover property (@(posedge clk) disable iff (!rst_n) publish && thermal_floored);

endmodule

bind msk_budget_allocator msk_tb_cover_alloc #(
    .NUM_CORES(NUM_CORES)
) u_tb_cover_alloc (
    .clk(clk),
    .rst_n(rst_n),
    .publish(u_output.publish && u_output.alloc_ready),
    .policy(policy_l),
    .reason(u_output.final_reason),
    .pkg_floored(share_pkg_floored),
    .rail_floored(|share_rail_floored),
    .thermal_floored(|share_thermal_floored)
);
