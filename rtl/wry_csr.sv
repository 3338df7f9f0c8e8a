// =============================================================================
// wry_csr.sv : APB4 registers, PMU counters and interrupts
// =============================================================================

module wry_csr
  import wry_pkg::*;
#(
  parameter bit MDPF_EN  = 1'b1,
  parameter bit THIN_EN  = 1'b1,
  parameter bit DECAY_EN = 1'b1,
  parameter bit PROBE_EN = 1'b1,
  parameter bit VOTE_EN  = 1'b1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                psel_i,
  input  logic                penable_i,
  input  logic                pwrite_i,
  input  logic [11:0]         paddr_i,
  input  logic [31:0]         pwdata_i,
  input  logic [3:0]          pstrb_i,
  input  logic [2:0]          pprot_i,
  output logic                pready_o,
  output logic [31:0]         prdata_o,
  output logic                pslverr_o,
  output logic                irq_o,
  output wry_cfg_t            cfg_o,
  input  logic                sampled_i,
  input  logic [2:0]          degree_i,
  output logic [NUM_PART-1:0] part_fence_o,
  input  logic [NUM_PART-1:0] part_busy_i,
  input  logic [NUM_PART-1:0] mdc_busy_i,
  output logic                flt_clear_o,
  output logic                walk_valid_o,
  output wry_walk_cmd_t       walk_cmd_o,
  input  logic                walk_done_i,
  input  logic                bus_err_valid_i,
  input  logic [PART_W-1:0]   bus_err_part_i,
  input  wry_pmu_evin_t       pmu_evin_i,
  input  wry_pmu_pctab_t      pmu_pctab_i,
  input  wry_pmu_mdc_t        pmu_mdc_i,
  input  wry_pmu_upd_t        pmu_upd_i,
  input  wry_pmu_pred_t       pmu_pred_i,
  input  wry_pmu_pfq_t        pmu_pfq_i,
  input  wry_pmu_mem_t        pmu_mem_i,
  input  wry_pmu_thr_t        pmu_thr_i
);

  assign pready_o     = 1'b1;
  assign prdata_o     = '0;
  assign pslverr_o    = 1'b0;
  assign irq_o        = 1'b0;
  assign cfg_o        = '0;
  assign part_fence_o = '0;
  assign flt_clear_o  = 1'b0;
  assign walk_valid_o = 1'b0;
  assign walk_cmd_o   = '0;

endmodule
