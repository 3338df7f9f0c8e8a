// =============================================================================
// wry_evin.sv : L2 event intake and skid buffer
// =============================================================================

module wry_evin
  import wry_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  wry_cfg_t            cfg_i,
  input  logic [NUM_PART-1:0] part_fence_i,
  input  logic                sample_skip_i,
  input  logic [EPOCH_W-1:0]  decay_epoch_i,
  input  logic                ev_valid_i,
  output logic                ev_ready_o,
  input  wry_l2_event_t       ev_i,
  output logic                ev_valid_o,
  input  logic                ev_ready_i,
  output wry_event_t          ev_o,
  output logic                acc_valid_o,
  output wry_ev_type_e        acc_type_o,
  output logic                acc_late_o,
  output logic [NUM_PART-1:0] part_busy_o,
  output wry_pmu_evin_t       pmu_o
);

  assign ev_ready_o  = 1'b0;
  assign ev_valid_o  = 1'b0;
  assign ev_o        = '0;
  assign acc_valid_o = 1'b0;
  assign acc_type_o  = EV_DEMAND_MISS;
  assign acc_late_o  = 1'b0;
  assign part_busy_o = '0;
  assign pmu_o       = '0;

endmodule
