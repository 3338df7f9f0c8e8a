// =============================================================================
// wry_mdc_resp.sv : metadata cache row out stage and output queues
// =============================================================================

module wry_mdc_resp
  import wry_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // From the lookup stage
  input logic                          load_i,
  input wry_mdc_out_e                  kind_i,
  input wry_md_req_t                   req_i,
  input logic                          hit_i,
  input logic         [MDC_SLOT_W-1:0] slot_i,
  input logic                          from_fr_i,
  input logic                          settled_i,
  input logic         [ KEY_TAG_W-1:0] key_tag_i,
  input logic         [      WB_W-1:0] wb_idx_i,
  input wry_row_t                      fr_row_i,
  input wry_row_t                      arr_rdata_i,

  // Changed rows written this cycle
  input logic                      res_write_i,
  input logic     [MDC_SLOT_W-1:0] res_slot_i,
  input wry_row_t                  res_row_i,

  output logic pred_space_o,
  output logic upd_space_o,

  // Predict responses
  output logic                         pred_next_valid_o,
  output logic          [PC_IDX_W-1:0] pred_next_idx_o,
  output logic                         pred_valid_o,
  input  logic                         pred_ready_i,
  output wry_pred_rsp_t                pred_o,

  // Update commands
  output logic         upd_valid_o,
  input  logic         upd_ready_i,
  output wry_upd_cmd_t upd_cmd_o,
  output wry_row_t     upd_row_o,

  // Evicted rows into the writeback buffer
  output logic            cap_valid_o,
  output logic [WB_W-1:0] cap_idx_o,

  output logic [NUM_PART-1:0] drain_busy_o,
  output logic [NUM_PART-1:0] part_busy_o
);

  `include "wry_assert.svh"

  localparam int unsigned PRED_DEPTH = 2;
  localparam int unsigned UPD_DEPTH = 2;

  // ===========================================================================
  // Stage 2: row out, decay, key-tag check
  // ===========================================================================
  logic                          s2_valid_q;
  wry_mdc_out_e                  s2_kind_q;
  wry_md_req_t                   s2_req_q;
  logic                          s2_hit_q;
  logic         [MDC_SLOT_W-1:0] s2_slot_q;
  logic                          s2_from_fr_q;
  logic                          s2_settled_q;
  logic         [ KEY_TAG_W-1:0] s2_key_tag_q;
  wry_row_t                      s2_row_q;
  logic         [      WB_W-1:0] s2_wb_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_kind_q    <= MDC_OUT_PRED;
      s2_req_q     <= '0;
      s2_hit_q     <= 1'b0;
      s2_slot_q    <= '0;
      s2_from_fr_q <= 1'b0;
      s2_settled_q <= 1'b0;
      s2_key_tag_q <= '0;
      s2_wb_idx_q  <= '0;
    end else begin
      s2_valid_q <= load_i;
      if (load_i) begin
        s2_kind_q    <= kind_i;
        s2_req_q     <= req_i;
        s2_hit_q     <= hit_i;
        s2_slot_q    <= slot_i;
        s2_from_fr_q <= from_fr_i;
        s2_settled_q <= settled_i;
        s2_key_tag_q <= key_tag_i;
        s2_wb_idx_q  <= wb_idx_i;
      end
    end
  end

  // Bypassed fill data is copied, because the fill register moves on
  always_ff @(posedge clk_i) begin
    if (load_i && from_fr_i) begin
      s2_row_q <= fr_row_i;
    end
  end

  // A request settled by the tag compare gets an empty row with the stored
  // key tag. It gives the same merge outcome and training discard as the
  // stored row, because only live entries and the key tag are read from it.
  wry_row_t settled_row;
  wry_row_t s2_row;
  wry_row_t s2_train_row;
  logic     pred_push;
  logic     upd_push;

  always_comb begin
    settled_row         = '0;
    settled_row.key_tag = s2_key_tag_q;
  end

  assign s2_row       = s2_settled_q ? settled_row : s2_from_fr_q ? s2_row_q : arr_rdata_i;
  assign s2_train_row = (res_write_i && res_slot_i == s2_slot_q) ? res_row_i : s2_row;
  assign pred_push    = s2_valid_q && s2_kind_q == MDC_OUT_PRED;
  assign upd_push     = s2_valid_q && s2_kind_q == MDC_OUT_TRAIN;
  assign cap_valid_o  = s2_valid_q && s2_kind_q == MDC_OUT_EVICT;
  assign cap_idx_o    = s2_wb_idx_q;

  // ===========================================================================
  // Response queue
  // ===========================================================================
  wry_pred_rsp_t [PRED_DEPTH-1:0] pred_q;
  logic          [           1:0] pred_cnt_q;
  logic                           pred_rptr_q;
  logic                           pred_wptr_q;
  logic                           pred_pop;
  wry_pred_rsp_t                  pred_new;

  always_comb begin
    pred_new.xlat   = s2_req_q.xlat;
    pred_new.pc     = s2_req_q.pc;
    pred_new.seq    = s2_req_q.seq;
    pred_new.part   = s2_req_q.part;
    pred_new.ns     = s2_req_q.ns;
    pred_new.hit    = s2_hit_q;
    pred_new.tag_ok = (s2_row.key_tag == s2_req_q.key_tag);
    pred_new.row    = wry_decay(s2_row, s2_req_q.epoch);
  end

  assign pred_next_valid_o = pred_push && (pred_cnt_q < 2'(PRED_DEPTH));
  assign pred_next_idx_o   = s2_req_q.pc.idx;
  assign pred_valid_o      = (pred_cnt_q != '0);
  assign pred_o            = pred_q[pred_rptr_q];
  assign pred_pop          = pred_valid_o && pred_ready_i;
  assign pred_space_o      = (3'(pred_cnt_q) + 3'(pred_push) - 3'(pred_pop)) < 3'(PRED_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_cnt_q  <= '0;
      pred_rptr_q <= 1'b0;
      pred_wptr_q <= 1'b0;
    end else begin
      pred_cnt_q <= pred_cnt_q + 2'(pred_push) - 2'(pred_pop);
      if (pred_push) begin
        pred_wptr_q <= !pred_wptr_q;
      end
      if (pred_pop) begin
        pred_rptr_q <= !pred_rptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_push) begin
      pred_q[pred_wptr_q] <= pred_new;
    end
  end

  // ===========================================================================
  // Update queue
  // ===========================================================================
  // A row waiting here takes every changed result of its slot, because the
  // update engine forwards only between updates it holds itself.
  wry_upd_cmd_t [UPD_DEPTH-1:0] upd_cmd_q;
  wry_row_t     [UPD_DEPTH-1:0] upd_row_q;
  logic         [UPD_DEPTH-1:0] upd_full_q;
  logic         [          1:0] upd_cnt_q;
  logic                         upd_rptr_q;
  logic                         upd_wptr_q;
  logic                         upd_pop;
  wry_upd_cmd_t                 upd_new;

  always_comb begin
    upd_new.xlat    = s2_req_q.xlat;
    upd_new.slot    = s2_slot_q;
    upd_new.part    = s2_req_q.part;
    upd_new.key_tag = s2_req_q.key_tag;
    upd_new.new_key = s2_req_q.new_key;
    upd_new.epoch   = s2_req_q.epoch;
    upd_new.seq     = s2_req_q.seq;
    upd_new.hist    = s2_req_q.hist;
    upd_new.succ    = s2_req_q.succ;
  end

  assign upd_valid_o = (upd_cnt_q != '0);
  assign upd_cmd_o   = upd_cmd_q[upd_rptr_q];
  assign upd_row_o   = upd_row_q[upd_rptr_q];
  assign upd_pop     = upd_valid_o && upd_ready_i;
  assign upd_space_o = (3'(upd_cnt_q) + 3'(upd_push) - 3'(upd_pop)) < 3'(UPD_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_cnt_q  <= '0;
      upd_rptr_q <= 1'b0;
      upd_wptr_q <= 1'b0;
      upd_full_q <= '0;
      upd_cmd_q  <= '0;
    end else begin
      upd_cnt_q <= upd_cnt_q + 2'(upd_push) - 2'(upd_pop);
      if (upd_pop) begin
        upd_rptr_q             <= !upd_rptr_q;
        upd_full_q[upd_rptr_q] <= 1'b0;
      end
      if (upd_push) begin
        upd_wptr_q             <= !upd_wptr_q;
        upd_full_q[upd_wptr_q] <= 1'b1;
        upd_cmd_q[upd_wptr_q]  <= upd_new;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < UPD_DEPTH; i++) begin
      if (upd_full_q[i] && res_write_i && res_slot_i == upd_cmd_q[i].slot) begin
        upd_row_q[i] <= res_row_i;
      end
    end
    if (upd_push) begin
      upd_row_q[upd_wptr_q] <= s2_train_row;
    end
  end

  // ===========================================================================
  // Partitions with work here
  // ===========================================================================
  always_comb begin
    drain_busy_o = '0;
    part_busy_o  = '0;
    if (upd_push) begin
      drain_busy_o[s2_req_q.part] = 1'b1;
    end
    for (int i = 0; i < UPD_DEPTH; i++) begin
      if (upd_full_q[i]) begin
        drain_busy_o[upd_cmd_q[i].part] = 1'b1;
      end
    end
    if (pred_push) begin
      part_busy_o[s2_req_q.part] = 1'b1;
    end
    if (pred_cnt_q != '0) begin
      part_busy_o[pred_q[pred_rptr_q].part] = 1'b1;
    end
    if (pred_cnt_q == 2'(PRED_DEPTH)) begin
      part_busy_o[pred_q[!pred_rptr_q].part] = 1'b1;
    end
  end

  // Request fields the row out stage does not use
  logic unused;

  assign unused = ^{s2_req_q.op, s2_req_q.row};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_pred_stable, (pred_valid_o && !pred_ready_i) |=> (pred_valid_o && $stable(pred_o)))
  `WRY_ASSERT(a_upd_stable, (upd_valid_o && !upd_ready_i) |=> (upd_valid_o && $stable(upd_cmd_o)))
  `WRY_ASSERT(a_upd_row_stable, (upd_valid_o && !upd_ready_i) |=> ($stable(upd_row_o) || $past
                                (res_write_i)))
  `WRY_ASSERT(a_pred_no_overflow, pred_push |-> (pred_cnt_q < 2'(PRED_DEPTH) || pred_pop))
  `WRY_ASSERT(a_upd_no_overflow, upd_push |-> (upd_cnt_q < 2'(UPD_DEPTH) || upd_pop))

endmodule
