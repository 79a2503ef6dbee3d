// Mudskipper-PMU top level

module msk_pmu
  import msk_pkg::*;
#(
  parameter int unsigned NUM_CORES = 64,
  parameter int unsigned NUM_RAILS = 8,
  parameter int unsigned NUM_EVENTS = 16
) (
  input logic clk,
  input logic rst_n,

  // APB4 slave
  input logic [APB_ADDR_W-1:0] paddr,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [APB_DATA_W-1:0] pwdata,
  input logic [APB_STRB_W-1:0] pstrb,
  input logic [2:0] pprot,
  output logic [APB_DATA_W-1:0] prdata,
  output logic pready,
  output logic pslverr,
  output logic irq,

  // Core activity and sensors
  input logic [NUM_CORES*NUM_EVENTS*ACT_W-1:0] core_activity,
  input logic [NUM_CORES*DROOP_W-1:0] droop_code,
  input logic [NUM_CORES*TEMP_W-1:0] temp_code,
  input logic [NUM_CORES-1:0] temp_valid,

  // Droop response
  output logic [NUM_CORES-1:0] clk_stretch,
  output logic [NUM_CORES-1:0] issue_throttle,

  // Clock generators
  output logic [NUM_CORES*CLK_CODE_W-1:0] clkgen_code,
  output logic [NUM_CORES-1:0] clkgen_req,
  input logic [NUM_CORES-1:0] clkgen_ack,

  // Idle-state handshakes
  input logic [NUM_CORES-1:0] idle_req,
  input logic [NUM_CORES-1:0] wake_event,
  output logic [NUM_CORES-1:0] core_clk_en,
  output logic [NUM_CORES-1:0] core_iso,
  output logic [NUM_CORES-1:0] ret_save,
  input logic [NUM_CORES-1:0] ret_save_ack,
  output logic [NUM_CORES-1:0] ret_restore,
  input logic [NUM_CORES-1:0] ret_restore_ack,
  output logic [NUM_CORES-1:0] pwr_sw_on,
  input logic [NUM_CORES-1:0] pwr_good,

  // Regulators
  output logic [NUM_RAILS*VCODE_W-1:0] vreg_code,
  output logic [NUM_RAILS-1:0] vreg_req,
  input logic [NUM_RAILS-1:0] vreg_ack,

  // Thermal
  input logic ext_hot_async,
  output logic crit_shutdown
);

endmodule
