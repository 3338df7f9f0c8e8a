// =============================================================================
// tb_mdc.sv : flat-port wrapper of wry_mdc for the unit test
// =============================================================================

module tb_mdc
  import wry_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NUM_PART-1:0] fence_i,
  input logic [NUM_PART-1:0] drop_i,
  input logic                ls_allow_i,

  input  logic                 req_valid_i,
  output logic                 req_ready_o,
  input  logic [          1:0] req_op_i,
  input  logic [   PART_W-1:0] req_part_i,
  input  logic [ROW_IDX_W-1:0] req_row_i,
  input  logic [KEY_TAG_W-1:0] req_key_tag_i,
  input  logic                 req_new_key_i,
  input  logic [  EPOCH_W-1:0] req_epoch_i,
  input  logic [    SEQ_W-1:0] req_seq_i,
  input  logic [ PC_IDX_W-1:0] req_pc_idx_i,
  input  logic [    GEN_W-1:0] req_pc_gen_i,
  input  logic [   LINE_W-1:0] req_succ_i,
  input  logic                 req_wait_i,

  input  logic                 xreq_valid_i,
  output logic                 xreq_ready_o,
  input  logic [          1:0] xreq_op_i,
  input  logic [   PART_W-1:0] xreq_part_i,
  input  logic [ROW_IDX_W-1:0] xreq_row_i,
  input  logic [KEY_TAG_W-1:0] xreq_key_tag_i,
  input  logic                 xreq_new_key_i,
  input  logic [  EPOCH_W-1:0] xreq_epoch_i,
  input  logic [    SEQ_W-1:0] xreq_seq_i,
  input  logic [ PC_IDX_W-1:0] xreq_pc_idx_i,
  input  logic [    GEN_W-1:0] xreq_pc_gen_i,
  input  logic [   LINE_W-1:0] xreq_succ_i,
  input  logic                 xreq_first_i,
  output logic [          2:0] xlat_done_o,

  input  logic                 mdpf_valid_i,
  output logic                 mdpf_ready_o,
  input  logic [   PART_W-1:0] mdpf_part_i,
  input  logic [ROW_IDX_W-1:0] mdpf_row_i,
  input  logic [    SEQ_W-1:0] mdpf_seq_i,
  input  logic                 mdpf_xlat_i,

  output logic                pred_next_valid_o,
  output logic [PC_IDX_W-1:0] pred_next_idx_o,
  output logic                pred_valid_o,
  input  logic                pred_ready_i,
  output logic [PC_IDX_W-1:0] pred_pc_idx_o,
  output logic [   GEN_W-1:0] pred_pc_gen_o,
  output logic                pred_xlat_o,
  output logic [   SEQ_W-1:0] pred_seq_o,
  output logic [  PART_W-1:0] pred_part_o,
  output logic                pred_hit_o,
  output logic                pred_tag_ok_o,
  output logic [ROW_BITS-1:0] pred_row_o,

  output logic                  upd_valid_o,
  input  logic                  upd_ready_i,
  output logic [MDC_SLOT_W-1:0] upd_slot_o,
  output logic                  upd_xlat_o,
  output logic [    PART_W-1:0] upd_part_o,
  output logic [ KEY_TAG_W-1:0] upd_key_tag_o,
  output logic                  upd_new_key_o,
  output logic [   EPOCH_W-1:0] upd_epoch_o,
  output logic [     SEQ_W-1:0] upd_seq_o,
  output logic [    LINE_W-1:0] upd_succ_o,
  output logic [  ROW_BITS-1:0] upd_row_o,
  input  logic                  upd_res_valid_i,
  input  logic [MDC_SLOT_W-1:0] upd_res_slot_i,
  input  logic                  upd_res_xlat_i,
  input  logic [           2:0] upd_res_outcome_i,
  input  logic [  ROW_BITS-1:0] upd_res_row_i,

  output logic                 fill_req_valid_o,
  input  logic                 fill_req_ready_i,
  output logic [   MSHR_W-1:0] fill_req_id_o,
  output logic [   PART_W-1:0] fill_req_part_o,
  output logic [ROW_IDX_W-1:0] fill_req_row_o,
  input  logic                 fill_rsp_valid_i,
  output logic                 fill_rsp_ready_o,
  input  logic [   MSHR_W-1:0] fill_rsp_id_i,
  input  logic                 fill_rsp_err_i,
  input  logic [ ROW_BITS-1:0] fill_rsp_row_i,

  output logic                 wb_req_valid_o,
  input  logic                 wb_req_ready_i,
  output logic [     WB_W-1:0] wb_req_id_o,
  output logic [   PART_W-1:0] wb_req_part_o,
  output logic [ROW_IDX_W-1:0] wb_req_row_o,
  output logic [ ROW_BITS-1:0] wb_req_data_o,
  input  logic                 wb_rsp_valid_i,
  input  logic [     WB_W-1:0] wb_rsp_id_i,
  input  logic                 wb_rsp_err_i,

  input  logic                walk_valid_i,
  input  logic [         1:0] walk_kind_i,
  input  logic [  PART_W-1:0] walk_part_i,
  output logic                walk_done_o,
  output logic [NUM_PART-1:0] part_busy_o,
  output wry_pmu_mdc_t        pmu_o,

  input  logic [MDC_SET_W-1:0] probe_set_i,
  output logic [ MDC_WAYS-1:0] probe_valid_o,

  // Data-array port, read through the hierarchy
  output logic                  array_read_o,
  output logic                  array_write_o,
  output logic [MDC_SLOT_W-1:0] array_slot_o,

  // Admission state, read through the hierarchy
  output logic                  admit_free_o,
  output logic                  xrow_busy_o,
  output logic                  res_held_o,

  // Fill operation in its first lookup cycle, read through the hierarchy
  output logic                  fill_first_o
);

  wry_md_req_t   req;
  wry_md_req_t   xreq;
  wry_md_req_t   mdpf;
  wry_pred_rsp_t pred;
  wry_upd_cmd_t  upd_cmd;
  wry_row_t      upd_row;
  wry_upd_res_t  upd_res;
  wry_fill_req_t fill_req;
  wry_fill_rsp_t fill_rsp;
  wry_wb_req_t   wb_req;
  wry_wb_rsp_t   wb_rsp;
  wry_walk_cmd_t walk_cmd;
  wry_pmu_mdc_t  pmu;

  // Request fields
  always_comb begin
    req         = '0;
    req.op      = wry_md_op_e'(req_op_i);
    req.part    = req_part_i;
    req.row     = req_row_i;
    req.key_tag = req_key_tag_i;
    req.new_key = req_new_key_i;
    req.epoch   = req_epoch_i;
    req.seq     = req_seq_i;
    req.pc.idx  = req_pc_idx_i;
    req.pc.gen  = req_pc_gen_i;
    req.hist    = 4'd1;
    req.succ[0] = req_succ_i;
    xreq         = '0;
    xreq.xlat    = 1'b1;
    xreq.op      = wry_md_op_e'(xreq_op_i);
    xreq.part    = xreq_part_i;
    xreq.row     = xreq_row_i;
    xreq.key_tag = xreq_key_tag_i;
    xreq.new_key = xreq_new_key_i;
    xreq.epoch   = xreq_epoch_i;
    xreq.seq     = xreq_seq_i;
    xreq.pc.idx  = xreq_pc_idx_i;
    xreq.pc.gen  = xreq_pc_gen_i;
    xreq.hist    = 4'd1;
    xreq.succ[0] = xreq_succ_i;
    mdpf        = '0;
    mdpf.xlat   = mdpf_xlat_i;
    mdpf.op     = MD_MDPF;
    mdpf.part   = mdpf_part_i;
    mdpf.row    = mdpf_row_i;
    mdpf.seq    = mdpf_seq_i;
  end

  // Update results and memory responses
  always_comb begin
    upd_res         = '0;
    upd_res.slot    = upd_res_slot_i;
    upd_res.xlat    = upd_res_xlat_i;
    upd_res.outcome = wry_upd_outcome_e'(upd_res_outcome_i);
    upd_res.row     = wry_row_t'(upd_res_row_i);
    fill_rsp        = '0;
    fill_rsp.id     = fill_rsp_id_i;
    fill_rsp.err    = fill_rsp_err_i;
    fill_rsp.row    = wry_row_t'(fill_rsp_row_i);
    wb_rsp.id       = wb_rsp_id_i;
    wb_rsp.err      = wb_rsp_err_i;
    wb_rsp.dropped  = 1'b0;
    walk_cmd.kind   = wry_walk_e'(walk_kind_i);
    walk_cmd.part   = walk_part_i;
  end

  wry_cfg_t cfg;

  assign cfg = '0;

  wry_mdc u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .part_fence_i     (fence_i),
      .part_drop_i      (drop_i),
      .ls_allow_i       (ls_allow_i),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req),
      .req_wait_i       (req_wait_i),
      .xreq_valid_i     (xreq_valid_i),
      .xreq_ready_o     (xreq_ready_o),
      .xreq_i           (xreq),
      .xreq_first_i     (xreq_first_i),
      .xlat_done_o      (xlat_done_o),
      .mdpf_valid_i     (mdpf_valid_i),
      .mdpf_ready_o     (mdpf_ready_o),
      .mdpf_i           (mdpf),
      .pred_next_valid_o(pred_next_valid_o),
      .pred_next_idx_o  (pred_next_idx_o),
      .pred_valid_o     (pred_valid_o),
      .pred_ready_i     (pred_ready_i),
      .pred_o           (pred),
      .upd_valid_o      (upd_valid_o),
      .upd_ready_i      (upd_ready_i),
      .upd_cmd_o        (upd_cmd),
      .upd_row_o        (upd_row),
      .upd_res_valid_i  (upd_res_valid_i),
      .upd_res_i        (upd_res),
      .fill_req_valid_o (fill_req_valid_o),
      .fill_req_ready_i (fill_req_ready_i),
      .fill_req_o       (fill_req),
      .fill_rsp_valid_i (fill_rsp_valid_i),
      .fill_rsp_ready_o (fill_rsp_ready_o),
      .fill_rsp_i       (fill_rsp),
      .wb_req_valid_o   (wb_req_valid_o),
      .wb_req_ready_i   (wb_req_ready_i),
      .wb_req_o         (wb_req),
      .wb_rsp_valid_i   (wb_rsp_valid_i),
      .wb_rsp_i         (wb_rsp),
      .walk_valid_i     (walk_valid_i),
      .walk_cmd_i       (walk_cmd),
      .walk_done_o      (walk_done_o),
      .part_busy_o      (part_busy_o),
      .pmu_o            (pmu),
      .obs_o            ()
  );

  // Responses and requests out
  assign pred_pc_idx_o   = pred.pc.idx;
  assign pred_pc_gen_o   = pred.pc.gen;
  assign pred_xlat_o     = pred.xlat;
  assign pred_seq_o      = pred.seq;
  assign pred_part_o     = pred.part;
  assign pred_hit_o      = pred.hit;
  assign pred_tag_ok_o   = pred.tag_ok;
  assign pred_row_o      = pred.row;
  assign upd_slot_o      = upd_cmd.slot;
  assign upd_xlat_o      = upd_cmd.xlat;
  assign upd_part_o      = upd_cmd.part;
  assign upd_key_tag_o   = upd_cmd.key_tag;
  assign upd_new_key_o   = upd_cmd.new_key;
  assign upd_epoch_o     = upd_cmd.epoch;
  assign upd_seq_o       = upd_cmd.seq;
  assign upd_succ_o      = upd_cmd.succ[0];
  assign upd_row_o       = upd_row;
  assign fill_req_id_o   = fill_req.id;
  assign fill_req_part_o = fill_req.part;
  assign fill_req_row_o  = fill_req.row;
  assign wb_req_id_o     = wb_req.id;
  assign wb_req_part_o   = wb_req.part;
  assign wb_req_row_o    = wb_req.row;
  assign wb_req_data_o   = wb_req.data;
  assign pmu_o           = pmu;

  // Valid bits of one set, read through the hierarchy
  assign probe_valid_o   = u_dut.u_lookup.valid_q[probe_set_i];
  assign array_read_o    = u_dut.arr_ce && !u_dut.arr_we;
  assign array_write_o   = u_dut.arr_we && u_dut.res_write;
  assign array_slot_o    = u_dut.arr_slot;
  assign admit_free_o    = u_dut.admit_free;
  assign xrow_busy_o     = u_dut.xrow_busy;
  assign res_held_o      = u_dut.res_held;

  assign fill_first_o = u_dut.u_lookup.s1_valid_q && u_dut.u_lookup.s1_first_q
                      && u_dut.u_lookup.s1_q.kind == MDC_OP_FILL;

endmodule
