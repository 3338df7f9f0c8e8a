// =============================================================================
// wry_mdc_formal.sv : formal harness of the metadata cache
// =============================================================================

module wry_mdc_formal
  import wry_pkg::*;
#(
  parameter logic [ROW_IDX_W-1:0] ROW_FREE = 18'h00180
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input wry_cfg_t                       cfg_i,
  input logic          [NUM_PART-1:0]   part_fence_i,
  input logic          [NUM_PART-1:0]   part_drop_i,
  input logic                           ls_allow_i,
  input logic                           req_valid_i,
  input wry_md_req_t                    req_i,
  input logic                           req_wait_i,
  input logic                           xreq_valid_i,
  input wry_md_req_t                    xreq_i,
  input logic                           xreq_first_i,
  input logic                           mdpf_valid_i,
  input wry_md_req_t                    mdpf_i,
  input logic                           pred_ready_i,
  input logic                           upd_ready_i,
  input logic                           upd_res_valid_i,
  input wry_upd_res_t                   upd_res_i,
  input logic                           fill_req_ready_i,
  input logic                           fill_rsp_valid_i,
  input wry_fill_rsp_t                  fill_rsp_i,
  input logic                           wb_req_ready_i,
  input logic                           wb_rsp_valid_i,
  input wry_wb_rsp_t                    wb_rsp_i,
  input logic                           walk_valid_i,
  input wry_walk_cmd_t                  walk_cmd_i,
  input logic          [ROW_IDX_W+1:0]  track_key_i,
  input logic          [    SEQ_W-1:0]  track_seq_i,
  input logic          [    SEQ_W-1:0]  track_pred_seq_i,
  input logic          [    SEQ_W-1:0]  track_xtrain_seq_i
);

  localparam int unsigned KEY_W     = PART_W + ROW_IDX_W;
  localparam int unsigned ENG_DEPTH = 2;
  localparam int unsigned VER_W     = 4;
  localparam int unsigned XLAT_AGE  = 32;
  localparam int unsigned XAGE_W    = $clog2(XLAT_AGE + 1);
  localparam int unsigned FLIGHT_W  = XSHARE_CNT_W + 1;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                         req_ready;
  logic                         xreq_ready;
  logic      [XSHARE_CNT_W-1:0] xlat_done;
  logic                         mdpf_ready;
  logic                         pred_next_valid;
  logic          [PC_IDX_W-1:0] pred_next_idx;
  logic                         pred_valid;
  wry_pred_rsp_t                pred;
  logic                         upd_valid;
  wry_upd_cmd_t                 upd_cmd;
  wry_row_t                     upd_row;
  logic                         fill_req_valid;
  wry_fill_req_t                fill_req;
  logic                         fill_rsp_ready;
  logic                         wb_req_valid;
  wry_wb_req_t                  wb_req;
  logic                         walk_done;
  logic          [NUM_PART-1:0] part_busy;
  wry_pmu_mdc_t                 pmu;

  wry_mdc u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .part_fence_i     (part_fence_i),
      .part_drop_i      (part_drop_i),
      .ls_allow_i       (ls_allow_i),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready),
      .req_i            (req_i),
      .req_wait_i       (req_wait_i),
      .xreq_valid_i     (xreq_valid_i),
      .xreq_ready_o     (xreq_ready),
      .xreq_i           (xreq_i),
      .xreq_first_i     (xreq_first_i),
      .xlat_done_o      (xlat_done),
      .mdpf_valid_i     (mdpf_valid_i),
      .mdpf_ready_o     (mdpf_ready),
      .mdpf_i           (mdpf_i),
      .pred_next_valid_o(pred_next_valid),
      .pred_next_idx_o  (pred_next_idx),
      .pred_valid_o     (pred_valid),
      .pred_ready_i     (pred_ready_i),
      .pred_o           (pred),
      .upd_valid_o      (upd_valid),
      .upd_ready_i      (upd_ready_i),
      .upd_cmd_o        (upd_cmd),
      .upd_row_o        (upd_row),
      .upd_res_valid_i  (upd_res_valid_i),
      .upd_res_i        (upd_res_i),
      .fill_req_valid_o (fill_req_valid),
      .fill_req_ready_i (fill_req_ready_i),
      .fill_req_o       (fill_req),
      .fill_rsp_valid_i (fill_rsp_valid_i),
      .fill_rsp_ready_o (fill_rsp_ready),
      .fill_rsp_i       (fill_rsp_i),
      .wb_req_valid_o   (wb_req_valid),
      .wb_req_ready_i   (wb_req_ready_i),
      .wb_req_o         (wb_req),
      .wb_rsp_valid_i   (wb_rsp_valid_i),
      .wb_rsp_i         (wb_rsp_i),
      .walk_valid_i     (walk_valid_i),
      .walk_cmd_i       (walk_cmd_i),
      .walk_done_o      (walk_done),
      .part_busy_o      (part_busy),
      .pmu_o            (pmu)
  );

  // ===========================================================================
  // Reset and request shape
  // ===========================================================================
  // Only the harness relies on an initial value, to place reset in the first
  // cycle.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  am_reset_first : assume property (@(posedge clk_i) started_q || !rst_ni);
  am_reset_once : assume property (@(posedge clk_i) !started_q || rst_ni);

  // The induction of the writeback order does not close with the
  // write-around, so sampled mode is held off there and the write-around is
  // checked to a bound by another task.
`ifdef MDC_SAMPLED_OFF
  am_sampled_off : assume property (@(posedge clk_i) !ls_allow_i);
`endif

  // The register block drops writes only of a fenced partition
  am_drop_fenced : assume property (@(posedge clk_i) (part_drop_i & ~part_fence_i) == '0);

  // Rows are limited to the bits in ROW_FREE, so every request falls in the
  // few sets those bits select.
  am_req_row : assume property (@(posedge clk_i) (req_i.row & ~ROW_FREE) == '0);
  am_mdpf_row : assume property (@(posedge clk_i) (mdpf_i.row & ~ROW_FREE) == '0);
  am_xreq_row : assume property (@(posedge clk_i) (xreq_i.row & ~ROW_FREE) == '0);
  am_req_op : assume property (@(posedge clk_i) req_i.op == MD_PREDICT || req_i.op == MD_TRAIN);
  am_xreq_op : assume property (@(posedge clk_i) xreq_i.op == MD_PREDICT || xreq_i.op == MD_TRAIN);
  am_mdpf_op : assume property (@(posedge clk_i) mdpf_i.op == MD_MDPF);

  // Each access pushes into the queue of its own class
  am_req_data : assume property (@(posedge clk_i) !req_i.xlat);
  am_xreq_xlat : assume property (@(posedge clk_i) xreq_i.xlat);

  // Handshakes
  logic req_take;
  logic xreq_take;
  logic mdpf_take;
  logic upd_take;
  logic fill_req_take;
  logic fill_rsp_take;
  logic wb_req_take;

  assign req_take      = req_valid_i && req_ready;
  assign xreq_take     = xreq_valid_i && xreq_ready;
  assign mdpf_take     = mdpf_valid_i && mdpf_ready;
  assign upd_take      = upd_valid && upd_ready_i;
  assign fill_req_take = fill_req_valid && fill_req_ready_i;
  assign fill_rsp_take = fill_rsp_valid_i && fill_rsp_ready;
  assign wb_req_take   = wb_req_valid && wb_req_ready_i;

  // ===========================================================================
  // Translation request port
  // ===========================================================================
  // The PC table presents both queue heads and both order flags from flops
  // (Wryneck-PF Translation Prefetching Specification, section 5).
  logic        [   KEY_W-1:0] req_key;
  logic        [   KEY_W-1:0] xreq_key;
  logic                       xreq_wait_q;
  wry_md_req_t                xreq_last_q;
  logic                       xfirst_wait_q;
  logic        [  XAGE_W-1:0] xhead_age_q;
  logic        [FLIGHT_W-1:0] xlat_flight_q;
  logic        [FLIGHT_W-1:0] xlat_taken;
  logic                       mdpf_xlat_take;

  assign req_key        = {req_i.part, req_i.row};
  assign xreq_key       = {xreq_i.part, xreq_i.row};
  assign mdpf_xlat_take = mdpf_take && mdpf_i.xlat;
  assign xlat_taken     = FLIGHT_W'(xreq_take) + FLIGHT_W'(mdpf_xlat_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xreq_wait_q   <= 1'b0;
      xfirst_wait_q <= 1'b0;
      xhead_age_q   <= '0;
      xlat_flight_q <= '0;
    end else begin
      xreq_wait_q   <= xreq_valid_i && !xreq_ready;
      xfirst_wait_q <= xreq_first_i && !xreq_ready;
      xlat_flight_q <= xlat_flight_q + xlat_taken - FLIGHT_W'(xlat_done);
      if (xreq_take) begin
        xhead_age_q <= '0;
      end else if (xreq_valid_i && xhead_age_q != XAGE_W'(XLAT_AGE)) begin
        xhead_age_q <= xhead_age_q + XAGE_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    xreq_last_q <= xreq_i;
  end

  // The translation head is a queue entry, so it stays with its payload
  // until it is taken (section 5).
  am_xreq_held : assume property (@(posedge clk_i)
      !xreq_wait_q || (xreq_valid_i && xreq_i == xreq_last_q));

  // The head is aged 32 cycles after it became the head. Once raised, the
  // flag stays high until the head is taken, because the mask of older data
  // requests only clears (section 5).
  am_xfirst_valid : assume property (@(posedge clk_i) !xreq_first_i || xreq_valid_i);
  am_xfirst_aged : assume property (@(posedge clk_i) !xreq_first_i || xhead_age_q == XAGE_W'(XLAT_AGE));
  am_xfirst_held : assume property (@(posedge clk_i) !xfirst_wait_q || xreq_first_i);

  // req_wait_i marks a data head with an older translation request of its
  // row still queued, so the translation queue is not empty. Of two heads of
  // one row the older goes first, so an aged head of that row finds the
  // data head held (sections 5 and 10).
  am_wait_queued : assume property (@(posedge clk_i) !req_wait_i || (req_valid_i && xreq_valid_i));
  am_xfirst_row : assume property (@(posedge clk_i)
      !(xreq_first_i && req_valid_i && req_key == xreq_key) || req_wait_i);

  // Share of the translation class. The PC table counts the queued requests
  // with those inside the unit, and the head is one of them. A translation
  // metadata prefetch is presented only with room beside the queued ones
  // (section 5).
  am_xreq_share : assume property (@(posedge clk_i) !xreq_valid_i || xlat_flight_q < FLIGHT_W'(XSHARE));
  am_mdpf_share : assume property (@(posedge clk_i)
      !(mdpf_valid_i && mdpf_i.xlat) || xlat_flight_q + FLIGHT_W'(xreq_valid_i) < FLIGHT_W'(XSHARE));

  // ===========================================================================
  // Walker
  // ===========================================================================
  logic walk_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q <= 1'b0;
    end else if (walk_valid_i && walk_cmd_i.kind != WALK_NONE) begin
      walk_busy_q <= 1'b1;
    end else if (walk_done) begin
      walk_busy_q <= 1'b0;
    end
  end

  am_walk_idle : assume property (@(posedge clk_i) !walk_valid_i || !walk_busy_q);
  am_walk_kind : assume property (@(posedge clk_i) walk_cmd_i.kind != wry_walk_e'(2'd3));

  // ===========================================================================
  // Update engine: two updates in flight, results in order
  // ===========================================================================
  logic [ENG_DEPTH-1:0][MDC_SLOT_W-1:0] eng_slot_q;
  logic [ENG_DEPTH-1:0][     SEQ_W-1:0] eng_seq_q;
  logic [ENG_DEPTH-1:0]                 eng_xlat_q;
  logic [          1:0]                 eng_cnt_q;
  logic                                 eng_rptr_q;
  logic                                 eng_wptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_slot_q <= '0;
      eng_seq_q  <= '0;
      eng_xlat_q <= '0;
      eng_cnt_q  <= '0;
      eng_rptr_q <= 1'b0;
      eng_wptr_q <= 1'b0;
    end else begin
      eng_cnt_q <= eng_cnt_q + 2'(upd_take) - 2'(upd_res_valid_i);
      if (upd_take) begin
        eng_slot_q[eng_wptr_q] <= upd_cmd.slot;
        eng_seq_q[eng_wptr_q]  <= upd_cmd.seq;
        eng_xlat_q[eng_wptr_q] <= upd_cmd.xlat;
        eng_wptr_q             <= !eng_wptr_q;
      end
      if (upd_res_valid_i) begin
        eng_rptr_q <= !eng_rptr_q;
      end
    end
  end

  am_eng_space : assume property (@(posedge clk_i) !upd_ready_i || eng_cnt_q < 2'(ENG_DEPTH));
  am_eng_res_held : assume property (@(posedge clk_i) !upd_res_valid_i || eng_cnt_q != '0);
  am_eng_res_slot : assume property (@(posedge clk_i)
      !upd_res_valid_i || upd_res_i.slot == eng_slot_q[eng_rptr_q]);
  am_eng_res_xlat : assume property (@(posedge clk_i)
      !upd_res_valid_i || upd_res_i.xlat == eng_xlat_q[eng_rptr_q]);

  // ===========================================================================
  // Reads and writes outstanding at the memory port
  // ===========================================================================
  logic [NUM_MSHR-1:0]            rd_out_q;
  logic [NUM_MSHR-1:0][KEY_W-1:0] rd_key_q;
  logic [  NUM_WB-1:0]            wr_out_q;
  logic [  NUM_WB-1:0][KEY_W-1:0] wr_key_q;
  logic [   KEY_W-1:0]            fill_key;
  logic [   KEY_W-1:0]            wb_key;

  assign fill_key = {fill_req.part, fill_req.row};
  assign wb_key   = {wb_req.part, wb_req.row};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
      rd_key_q <= '0;
      wr_out_q <= '0;
      wr_key_q <= '0;
    end else begin
      if (fill_rsp_take) begin
        rd_out_q[fill_rsp_i.id] <= 1'b0;
      end
      if (fill_req_take) begin
        rd_out_q[fill_req.id] <= 1'b1;
        rd_key_q[fill_req.id] <= fill_key;
      end
      if (wb_rsp_valid_i) begin
        wr_out_q[wb_rsp_i.id] <= 1'b0;
      end
      if (wb_req_take) begin
        wr_out_q[wb_req.id] <= 1'b1;
        wr_key_q[wb_req.id] <= wb_key;
      end
    end
  end

  am_fill_rsp_id : assume property (@(posedge clk_i) !fill_rsp_valid_i || rd_out_q[fill_rsp_i.id]);
  am_wb_rsp_id : assume property (@(posedge clk_i) !wb_rsp_valid_i || wr_out_q[wb_rsp_i.id]);

  // ===========================================================================
  // Eviction versions of one tracked row
  // ===========================================================================
  // The data array is cut, so its read data is free. Each eviction of the
  // tracked row is made to read the next version number in the low data
  // bits, and the buffer must then carry only the newest one. A
  // written-around row is captured from the fill register a cycle after it
  // takes its entry, and counts as an eviction of the version it carries.
  logic [KEY_W-1:0] track_key;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      track_key <= track_key_i;
    end
  end

  logic             around_cap;
  logic             cap_valid;
  logic [ WB_W-1:0] cap_idx;
  logic             cap_tracked;
  logic [VER_W-1:0] cap_ver;
  logic [VER_W-1:0] ver_q;

  assign around_cap  = u_dut.around_cap_q;
  assign cap_valid   = u_dut.cap_valid || around_cap;
  assign cap_idx     = around_cap ? u_dut.around_idx_q : u_dut.cap_idx;
  assign cap_tracked = cap_valid && u_dut.u_wb.key_q[cap_idx] == track_key;
  assign cap_ver     = around_cap ? u_dut.fr_row[VER_W-1:0] : u_dut.arr_rdata[VER_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ver_q <= '0;
    end else if (cap_tracked) begin
      ver_q <= ver_q + VER_W'(1);
    end
  end

  am_track_row : assume property (@(posedge clk_i) (track_key[ROW_IDX_W-1:0] & ~ROW_FREE) == '0);
  am_cap_ver : assume property (@(posedge clk_i) !cap_tracked || cap_ver == ver_q + VER_W'(1));

  // ===========================================================================
  // Internal state used by the properties
  // ===========================================================================
  logic [NUM_MSHR-1:0]                 mshr_valid;
  logic [NUM_MSHR-1:0][     KEY_W-1:0] mshr_key;
  logic [NUM_MSHR-1:0]                 mshr_from_wb;
  logic [NUM_MSHR-1:0]                 mshr_need_req;
  logic [NUM_MSHR-1:0]                 mshr_loaded;
  logic [NUM_MSHR-1:0][      WB_W-1:0] mshr_wb_idx;
  logic                                freq_valid;
  wry_fill_req_t                       freq;
  logic [  NUM_WB-1:0][           1:0] wb_state;
  logic [  NUM_WB-1:0][     KEY_W-1:0] wb_entry_key;
  logic [  NUM_WB-1:0]                 wb_pinned;
  logic [  NUM_WB-1:0]                 wb_data_ok;
  logic [  NUM_WB-1:0][     VER_W-1:0] wb_ver;
  logic                                out_valid;
  wry_wb_req_t                         out;
  logic                                fr_valid;
  logic [  MSHR_W-1:0]                 fr_mshr;
  logic                                s1_request;
  wry_md_req_t                         pop_req;

  assign mshr_valid    = u_dut.u_miss.mshr_valid_q;
  assign mshr_key      = u_dut.u_miss.mshr_key_q;
  assign mshr_from_wb  = u_dut.u_miss.mshr_from_wb_q;
  assign mshr_need_req = u_dut.u_miss.mshr_need_req_q;
  assign mshr_loaded   = u_dut.u_miss.mshr_loaded_q;
  assign mshr_wb_idx   = u_dut.u_miss.mshr_wb_idx_q;
  assign freq_valid    = u_dut.u_miss.freq_valid_q;
  assign freq          = u_dut.u_miss.freq_q;
  assign wb_pinned     = u_dut.u_wb.pinned_q;
  assign wb_data_ok    = u_dut.u_wb.data_ok_q;
  assign out_valid     = u_dut.u_wb.out_valid_q;
  assign out           = u_dut.u_wb.out_q;
  assign fr_valid      = u_dut.u_miss.fr_valid_q;
  assign fr_mshr       = u_dut.u_miss.fr_mshr_q;
  assign s1_request    = u_dut.s1_valid
                       && (u_dut.s1_op.kind == MDC_OP_REQ || u_dut.s1_op.kind == MDC_OP_REPLAY);
  assign pop_req       = wry_md_req_t'(u_dut.u_miss.u_wait_ram.mem[u_dut.u_miss.pop_idx]);

  for (genvar i = 0; i < NUM_WB; i++) begin : g_wb_view
    assign wb_state[i]     = u_dut.u_wb.state_q[i];
    assign wb_entry_key[i] = u_dut.u_wb.key_q[i];
    assign wb_ver[i]       = u_dut.u_wb.data_q[i][VER_W-1:0];
  end

  // ===========================================================================
  // MSHR uniqueness
  // ===========================================================================
  a_mshr_rd_id_free : assert property (@(posedge clk_i) !rst_ni || !(fill_req_valid && rd_out_q[fill_req.id]));

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_mshr
    a_mshr_rd_one_per_row : assert property (@(posedge clk_i)
        !rst_ni || !(fill_req_valid && rd_out_q[i] && rd_key_q[i] == fill_key));

    // Outstanding reads and the fill request register against the MSHRs
    h_mshr_rd_state : assert property (@(posedge clk_i)
        !rst_ni || !rd_out_q[i] || (mshr_valid[i] && !mshr_from_wb[i] && !mshr_need_req[i]
                                    && !mshr_loaded[i] && rd_key_q[i] == mshr_key[i]));
    h_mshr_rd_or_freq : assert property (@(posedge clk_i)
        !rst_ni || !(mshr_valid[i] && !mshr_from_wb[i] && !mshr_need_req[i] && !mshr_loaded[i])
        || (rd_out_q[i] != (freq_valid && freq.id == MSHR_W'(i))));
    h_mshr_need_req : assert property (@(posedge clk_i)
        !rst_ni || !mshr_need_req[i] || (mshr_valid[i] && !mshr_from_wb[i] && !mshr_loaded[i]));
    h_mshr_loaded : assert property (@(posedge clk_i)
        !rst_ni || !(mshr_valid[i] && mshr_loaded[i]) || (fr_valid && fr_mshr == MSHR_W'(i)));
  end

  h_mshr_freq : assert property (@(posedge clk_i)
      !rst_ni || !freq_valid || (mshr_valid[freq.id] && !mshr_from_wb[freq.id] && !mshr_need_req[freq.id]
                                 && !mshr_loaded[freq.id] && {freq.part, freq.row} == mshr_key[freq.id]));
  h_mshr_fill_reg : assert property (@(posedge clk_i)
      !rst_ni || !fr_valid || (mshr_valid[fr_mshr] && mshr_loaded[fr_mshr]));
  h_mshr_reserved : assert property (@(posedge clk_i) !rst_ni || u_dut.mh_free_cnt >= u_dut.unresolved);
  h_mshr_wait_reserved : assert property (@(posedge clk_i)
      !rst_ni || u_dut.mh_wait_free_cnt >= u_dut.unresolved);

  // The free counts are flops and must match the valid bits
  logic [MSHR_W:0]                  free_count;
  logic [$clog2(REPLAY_DEPTH):0]    wait_free_count;

  always_comb begin
    free_count      = '0;
    wait_free_count = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      free_count = free_count + (MSHR_W + 1)'(!mshr_valid[i]);
    end
    for (int i = 0; i < REPLAY_DEPTH; i++) begin
      wait_free_count = wait_free_count + ($clog2(REPLAY_DEPTH) + 1)'(!u_dut.u_miss.wslot_valid_q[i]);
    end
  end

  h_mshr_free_count : assert property (@(posedge clk_i) !rst_ni || u_dut.mh_free_cnt == free_count);
  h_mshr_wait_free_count : assert property (@(posedge clk_i)
      !rst_ni || u_dut.mh_wait_free_cnt == wait_free_count);

  // ===========================================================================
  // Waiter lists
  // ===========================================================================
  // The harness records for each waiter slot the MSHR whose list it joined
  // and its place in that list, and for each list its length. The lists can
  // then be checked slot by slot, which the induction needs to show that a
  // pop always frees a valid slot.
  localparam int unsigned WAIT_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned LEN_W  = WAIT_W + 1;
  localparam int unsigned SUM_W  = LEN_W + MSHR_W + 1;

  logic [REPLAY_DEPTH-1:0]              wslot_valid;
  logic [REPLAY_DEPTH-1:0][ WAIT_W-1:0] wslot_next;
  logic [    NUM_MSHR-1:0]              listed;
  logic [    NUM_MSHR-1:0][ WAIT_W-1:0] list_head;
  logic [    NUM_MSHR-1:0][ WAIT_W-1:0] list_tail;
  logic                                 wait_push;
  logic [      MSHR_W-1:0]              wait_mshr;
  logic [      WAIT_W-1:0]              wait_slot;
  logic                                 wait_pop;
  logic [REPLAY_DEPTH-1:0][ MSHR_W-1:0] owner_q;
  logic [REPLAY_DEPTH-1:0][  LEN_W-1:0] rank_q;
  logic [    NUM_MSHR-1:0][  LEN_W-1:0] len_q;
  logic [       SUM_W-1:0]              len_sum;

  assign wslot_valid = u_dut.u_miss.wslot_valid_q;
  assign wslot_next  = u_dut.u_miss.next_q;
  assign listed      = u_dut.u_miss.listed_q;
  assign list_head   = u_dut.u_miss.head_q;
  assign list_tail   = u_dut.u_miss.tail_q;
  assign wait_push   = u_dut.u_miss.wait_valid_i;
  assign wait_mshr   = u_dut.u_miss.wait_mshr_i;
  assign wait_slot   = u_dut.u_miss.wfree_idx;
  assign wait_pop    = u_dut.u_miss.pop;

  // A pop takes the head of the fill register's list, so every slot of that
  // list moves up one place. A slot pushed in the same cycle is placed after
  // the others.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      rank_q  <= '0;
      len_q   <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHR; m++) begin
        len_q[m] <= len_q[m] - LEN_W'(wait_pop && fr_mshr == MSHR_W'(m))
                  + LEN_W'(wait_push && wait_mshr == MSHR_W'(m));
      end
      for (int s = 0; s < REPLAY_DEPTH; s++) begin
        if (wait_pop && owner_q[s] == fr_mshr) begin
          rank_q[s] <= rank_q[s] - LEN_W'(1);
        end
      end
      if (wait_push) begin
        owner_q[wait_slot] <= wait_mshr;
        rank_q[wait_slot]  <= len_q[wait_mshr] - LEN_W'(wait_pop && fr_mshr == wait_mshr);
      end
    end
  end

  always_comb begin
    len_sum = SUM_W'(u_dut.mh_wait_free_cnt);
    for (int m = 0; m < NUM_MSHR; m++) begin
      len_sum = len_sum + SUM_W'(len_q[m]);
    end
  end

  h_mshr_wait_len : assert property (@(posedge clk_i) !rst_ni || len_sum == SUM_W'(REPLAY_DEPTH));

  // Each valid slot has a place in a live list that no other slot of the
  // list holds, and every place but the last links to the one after it.
  for (genvar s = 0; s < REPLAY_DEPTH; s++) begin : g_wait_slot
    logic [MSHR_W-1:0] owner;
    logic [WAIT_W-1:0] next;

    assign owner = owner_q[s];
    assign next  = wslot_next[s];

    h_mshr_wait_slot : assert property (@(posedge clk_i)
        !rst_ni || !wslot_valid[s] || (listed[owner] && rank_q[s] < len_q[owner]));
    h_mshr_wait_next : assert property (@(posedge clk_i)
        !rst_ni || !wslot_valid[s] || rank_q[s] == len_q[owner] - LEN_W'(1)
        || (wslot_valid[next] && owner_q[next] == owner && rank_q[next] == rank_q[s] + LEN_W'(1)));

    for (genvar t = s + 1; t < REPLAY_DEPTH; t++) begin : g_pair
      h_mshr_wait_place : assert property (@(posedge clk_i)
          !rst_ni || !(wslot_valid[s] && wslot_valid[t] && owner_q[s] == owner_q[t]
                       && rank_q[s] == rank_q[t]));
    end
  end

  // A listed MSHR is valid, its head holds the first place and its tail the
  // last, and an MSHR that is not listed owns no slot.
  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_wait_list
    logic [WAIT_W-1:0] head;
    logic [WAIT_W-1:0] tail;

    assign head = list_head[m];
    assign tail = list_tail[m];

    h_mshr_wait_list : assert property (@(posedge clk_i)
        !rst_ni || (listed[m] ? (mshr_valid[m] && wslot_valid[head] && owner_q[head] == MSHR_W'(m)
                                 && rank_q[head] == '0 && wslot_valid[tail]
                                 && owner_q[tail] == MSHR_W'(m) && rank_q[tail] == len_q[m] - LEN_W'(1))
                              : len_q[m] == '0));
  end

  // ===========================================================================
  // Writeback ordering
  // ===========================================================================
  a_wb_wr_id_free : assert property (@(posedge clk_i) !rst_ni || !(wb_req_valid && wr_out_q[wb_req.id]));
  a_wb_wr_newest : assert property (@(posedge clk_i)
      !rst_ni || !(wb_req_valid && wb_key == track_key && wb_req.data[VER_W-1:0] != ver_q));

  for (genvar i = 0; i < NUM_WB; i++) begin : g_wb
    a_wb_wr_one_per_row : assert property (@(posedge clk_i)
        !rst_ni || !(wb_req_valid && wr_out_q[i] && wr_key_q[i] == wb_key));

    // Outstanding writes and the write register against the buffer entries
    h_wb_wr_state : assert property (@(posedge clk_i)
        !rst_ni || !wr_out_q[i] || (wb_state[i] == 2'd2 && wr_key_q[i] == wb_entry_key[i]
                                    && !(out_valid && out.id == WB_W'(i))));
    h_wb_issued : assert property (@(posedge clk_i)
        !rst_ni || wb_state[i] != 2'd2 || (wr_out_q[i] != (out_valid && out.id == WB_W'(i))));
    h_wb_pinned : assert property (@(posedge clk_i)
        !rst_ni || (wb_state[i] != 2'd3 || wb_pinned[i]) && (wb_state[i] != 2'd0 || !wb_pinned[i]));
    h_wb_data_ok : assert property (@(posedge clk_i)
        !rst_ni || wb_state[i] == 2'd0 || wb_state[i] == 2'd1 || wb_data_ok[i]);
    h_wb_ver : assert property (@(posedge clk_i)
        !rst_ni || !(wb_state[i] != 2'd0 && wb_data_ok[i] && wb_entry_key[i] == track_key
                     && wb_ver[i] != ver_q));
  end

  h_wb_out : assert property (@(posedge clk_i)
      !rst_ni || !out_valid || (wb_state[out.id] == 2'd2 && {out.part, out.row} == wb_entry_key[out.id]
                                && !(out.part == track_key[KEY_W-1:ROW_IDX_W]
                                     && out.row == track_key[ROW_IDX_W-1:0]
                                     && out.data[VER_W-1:0] != ver_q)));
  h_wb_capture : assert property (@(posedge clk_i)
      !rst_ni || !cap_valid || (wb_state[cap_idx] == 2'd1 && !wb_data_ok[cap_idx]
                                && (around_cap ? !u_dut.cap_valid
                                               : u_dut.u_lookup.s1_valid_q && u_dut.u_lookup.s1_q.kind[1])));

  for (genvar i = 0; i < NUM_WB; i++) begin : g_wb_capture
    h_wb_no_data : assert property (@(posedge clk_i)
        !rst_ni || wb_state[i] != 2'd1 || wb_data_ok[i] || (cap_valid && cap_idx == WB_W'(i)));
  end

  // ===========================================================================
  // Sampled-mode write-around
  // ===========================================================================
  // While a write-around is open, its row is in no buffer entry and no
  // eviction is being captured, so the entry it takes when its miss register
  // is freed is the only one of the row.
  logic              around_open;
  logic [ KEY_W-1:0] around_key;
  logic [NUM_WB-1:0] around_buffered;

  assign around_open = fr_valid && u_dut.u_miss.fr_around_q;
  assign around_key  = mshr_key[fr_mshr];

  for (genvar i = 0; i < NUM_WB; i++) begin : g_wb_around
    assign around_buffered[i] = wb_state[i] != 2'd0 && wb_entry_key[i] == around_key;
  end

  a_wb_around_mshr : assert property (@(posedge clk_i)
      !rst_ni || !around_open || (mshr_valid[fr_mshr] && mshr_loaded[fr_mshr] && !mshr_from_wb[fr_mshr]
                                  && u_dut.u_miss.fr_filled_q));
  a_wb_around_alone : assert property (@(posedge clk_i)
      !rst_ni || !around_open || (!u_dut.cap_valid && around_buffered == '0));
  a_wb_around_end : assert property (@(posedge clk_i)
      !rst_ni || !(around_open && u_dut.u_miss.around_end_q)
      || (!u_dut.u_miss.rp_valid_q && !u_dut.u_miss.fr_in_use_i));

  c_wb_around_capture : cover property (@(posedge clk_i) rst_ni && around_cap);

`ifdef MDC_SAMPLED_OFF
  h_wb_around_off : assert property (@(posedge clk_i) !rst_ni || !(around_open || around_cap));
`endif

  // ===========================================================================
  // Fills against the writeback buffer
  // ===========================================================================
  logic [NUM_WB-1:0] wb_entry_fill;

  for (genvar i = 0; i < NUM_WB; i++) begin : g_fill
    assign wb_entry_fill[i] = wb_state[i] != 2'd0 && wb_entry_key[i] == fill_key;

    a_fill_rd_not_behind_wr : assert property (@(posedge clk_i)
        !rst_ni || !(fill_req_valid && wr_out_q[i] && wr_key_q[i] == fill_key));
    a_fill_not_buffered : assert property (@(posedge clk_i) !rst_ni || !(fill_req_valid && wb_entry_fill[i]));
  end

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_fill_wr
    a_fill_wr_not_behind_rd : assert property (@(posedge clk_i)
        !rst_ni || !(wb_req_valid && rd_out_q[i] && rd_key_q[i] == wb_key));
  end

  a_fill_buf_newest : assert property (@(posedge clk_i)
      !rst_ni || !(u_dut.u_miss.fr_load_wb && mshr_key[u_dut.u_miss.wbf_mshr] == track_key
                   && u_dut.u_miss.wbf_data_i[VER_W-1:0] != ver_q));

  // An unfilled row is neither cached nor, unless it is served from there,
  // in the buffer. The address tags in S1 always equal the tag array. The
  // key-tag array is cut, so its read data is free.
  logic [MDC_WAYS-1:0][MDC_TAG_W-1:0] s1_tag_word;
  logic [MDC_WAYS-1:0][MDC_TAG_W-1:0] s1_tag_now;

  assign s1_tag_word = u_dut.u_lookup.u_tags.mem[u_dut.u_lookup.s1_q.set];

  for (genvar w = 0; w < MDC_WAYS; w++) begin : g_s1_tag
    assign s1_tag_now[w] = u_dut.u_lookup.tags_now[w].tag;
  end

  h_fill_s1_tags : assert property (@(posedge clk_i)
      !rst_ni || !u_dut.u_lookup.s1_valid_q || s1_tag_now == s1_tag_word);
  h_fill_s1_set : assert property (@(posedge clk_i)
      !rst_ni || !u_dut.u_lookup.s1_valid_q || u_dut.u_lookup.s1_q.kind == 2'd1 || u_dut.u_lookup.s1_q.kind == 2'd3
      || u_dut.u_lookup.s1_q.set == u_dut.u_lookup.s1_q.key[MDC_SET_W-1:0]);
  h_fill_fr_order : assert property (@(posedge clk_i)
      !rst_ni || !fr_valid || ((!u_dut.u_miss.fr_filled_q || u_dut.u_miss.fr_issued_q)
                               && (!u_dut.u_miss.fr_discard_q || !u_dut.u_miss.fr_issued_q)));
  h_fill_s1_fill : assert property (@(posedge clk_i)
      !rst_ni || !u_dut.u_lookup.s1_valid_q || u_dut.u_lookup.s1_q.kind != 2'd2
      || (fr_valid && mshr_key[fr_mshr] == u_dut.u_lookup.s1_q.key && u_dut.u_miss.fr_issued_q
          && !u_dut.u_miss.fr_filled_q && !u_dut.u_miss.fr_discard_q));

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_unfilled
    logic [ MDC_SET_W-1:0] set;
    logic [ MDC_TAG_W-1:0] tag;
    logic [  MDC_WAYS-1:0][MDC_TAG_W-1:0] word;
    logic [  MDC_WAYS-1:0] cached;
    logic [    NUM_WB-1:0] buffered;

    assign set  = mshr_key[i][MDC_SET_W-1:0];
    assign tag  = {mshr_key[i][KEY_W-1:ROW_IDX_W], mshr_key[i][ROW_IDX_W-1:MDC_SET_W]};
    assign word = u_dut.u_lookup.u_tags.mem[set];

    for (genvar w = 0; w < MDC_WAYS; w++) begin : g_way
      assign cached[w] = u_dut.u_lookup.valid_q[set][w] && word[w] == tag;
    end
    for (genvar j = 0; j < NUM_WB; j++) begin : g_buf
      assign buffered[j] = wb_state[j] != 2'd0 && wb_entry_key[j] == mshr_key[i];
    end

    h_fill_not_cached : assert property (@(posedge clk_i)
        !rst_ni || !(mshr_valid[i] && !mshr_loaded[i] && cached != '0));
    h_fill_not_buffered : assert property (@(posedge clk_i)
        !rst_ni || !(mshr_valid[i] && !mshr_loaded[i] && !mshr_from_wb[i] && buffered != '0));
    h_fill_from_buffer : assert property (@(posedge clk_i)
        !rst_ni || !(mshr_valid[i] && !mshr_loaded[i] && mshr_from_wb[i])
        || (wb_state[mshr_wb_idx[i]] != 2'd0 && wb_pinned[mshr_wb_idx[i]] && wb_data_ok[mshr_wb_idx[i]]
            && wb_entry_key[mshr_wb_idx[i]] == mshr_key[i]));
  end

`ifdef MDC_FILL_ORDER
  // ===========================================================================
  // One install write per fill
  // ===========================================================================
  // A fill is written by its fill operation, or by the result of the first
  // training replayed after it when the fill was deferred. A fill whose way
  // is still valid when its register is released must have been written.
  logic                 fr_load;
  logic                 install_now;
  logic                 install_seen_q;
  logic                 fr_kept;
  logic [MDC_SET_W-1:0] fr_set;

  assign fr_load     = u_dut.u_miss.fr_load_dram || u_dut.u_miss.fr_load_wb;
  assign install_now = (u_dut.u_lookup.fill_done_o && u_dut.s1_wr)
                     || (u_dut.u_lookup.ifq_push && u_dut.u_lookup.s1_install);
  assign fr_set      = mshr_key[fr_mshr][MDC_SET_W-1:0];
  assign fr_kept     = u_dut.u_miss.fr_release && u_dut.u_miss.fr_filled_q
                     && u_dut.u_lookup.valid_q[fr_set][u_dut.u_miss.fr_way_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_seen_q <= 1'b0;
    end else if (fr_load) begin
      install_seen_q <= 1'b0;
    end else if (install_now) begin
      install_seen_q <= 1'b1;
    end
  end

  a_fill_one_install : assert property (@(posedge clk_i)
      !rst_ni || (!(install_now && install_seen_q)
                  && !(fr_kept && !install_now && !install_seen_q)));

  c_fill_deferred_install : cover property (@(posedge clk_i)
      rst_ni && u_dut.u_lookup.ifq_push && u_dut.u_lookup.s1_install);

  // ===========================================================================
  // No answer behind a held training
  // ===========================================================================
  // A training of the tracked row and a predict of that row taken after it
  // are chosen by their seq. Until the training's result has come back from
  // the engine, or the training has been discarded, the predict must not be
  // answered.
  logic [SEQ_W-1:0] train_seq;
  logic [SEQ_W-1:0] pred_seq;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      train_seq <= track_seq_i;
      pred_seq  <= track_pred_seq_i;
    end
  end

  logic        req_tracked_row;
  logic        train_take;
  logic        pred_take;
  logic        train_seen_q;
  logic        train_open_q;
  logic        pred_behind_q;
  logic        train_end;
  logic        pred_answer;

  assign req_tracked_row = {req_i.part, req_i.row} == track_key;
  assign train_take      = req_take && req_i.seq == train_seq;
  assign pred_take       = req_take && req_i.seq == pred_seq;

  assign train_end = (upd_res_valid_i && eng_seq_q[eng_rptr_q] == train_seq)
                   || (u_dut.s1_discard && s1_request && u_dut.s1_op.req.seq == train_seq)
                   || (u_dut.mh_discard && pop_req.seq == train_seq);

  assign pred_answer = u_dut.out_load && u_dut.out_kind == MDC_OUT_PRED && s1_request
                     && u_dut.s1_op.req.seq == pred_seq;

  // Each tracked seq is carried by one request of the tracked row, which is
  // a training and a predict, and never by a metadata prefetch.
  am_train_seq : assume property (@(posedge clk_i)
      !train_take || (req_i.op == MD_TRAIN && req_tracked_row && !train_seen_q));
  am_pred_seq : assume property (@(posedge clk_i)
      !pred_take || (req_i.op == MD_PREDICT && req_tracked_row && train_open_q && !pred_behind_q));
  am_seq_apart : assume property (@(posedge clk_i) train_seq != pred_seq);
  am_mdpf_seq : assume property (@(posedge clk_i) mdpf_i.seq != train_seq && mdpf_i.seq != pred_seq);
  // Both classes number their events from one count
  am_xreq_seq : assume property (@(posedge clk_i) xreq_i.seq != train_seq && xreq_i.seq != pred_seq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_seen_q  <= 1'b0;
      train_open_q  <= 1'b0;
      pred_behind_q <= 1'b0;
    end else begin
      if (train_take) begin
        train_seen_q <= 1'b1;
        train_open_q <= 1'b1;
      end else if (train_end) begin
        train_open_q <= 1'b0;
      end
      if (pred_take) begin
        pred_behind_q <= 1'b1;
      end
    end
  end

  a_fill_held_training : assert property (@(posedge clk_i) !rst_ni || !(pred_answer && train_open_q));

  c_fill_held_training : cover property (@(posedge clk_i) rst_ni && pred_answer && pred_behind_q);
`endif

`ifdef MDC_PROGRESS
  // ===========================================================================
  // Fair environment of the progress proof
  // ===========================================================================
  // Memory answers every read and write within MEM_LAT cycles of its request
  // handshake, the update engine returns each result within UPD_LAT cycles,
  // and no ready input stays low for two cycles running.
  localparam int unsigned MEM_LAT        = 2;
  localparam int unsigned UPD_LAT        = 2;
  localparam int unsigned LAT_W          = 2;
  localparam int unsigned PROGRESS_BOUND = 16;
  localparam int unsigned AGE_W          = 5;

  logic [NUM_MSHR-1:0][LAT_W-1:0] rd_age_q;
  logic [  NUM_WB-1:0][LAT_W-1:0] wr_age_q;
  logic [NUM_MSHR-1:0]            rd_due;
  logic [  NUM_WB-1:0]            wr_due;

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_rd_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_age_q[i] <= '0;
      end else if (!rd_out_q[i]) begin
        rd_age_q[i] <= '0;
      end else if (rd_age_q[i] != '1) begin
        rd_age_q[i] <= rd_age_q[i] + LAT_W'(1);
      end
    end

    assign rd_due[i] = rd_out_q[i] && rd_age_q[i] >= LAT_W'(MEM_LAT - 1);
  end

  for (genvar i = 0; i < NUM_WB; i++) begin : g_wr_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_age_q[i] <= '0;
      end else if (!wr_out_q[i]) begin
        wr_age_q[i] <= '0;
      end else if (wr_age_q[i] != '1) begin
        wr_age_q[i] <= wr_age_q[i] + LAT_W'(1);
      end
    end

    assign wr_due[i] = wr_out_q[i] && wr_age_q[i] >= LAT_W'(MEM_LAT - 1);
  end

  am_fill_rsp_due : assume property (@(posedge clk_i)
      rd_due == '0 || (fill_rsp_valid_i && rd_due[fill_rsp_i.id]));
  am_wb_rsp_due : assume property (@(posedge clk_i)
      wr_due == '0 || (wb_rsp_valid_i && wr_due[wb_rsp_i.id]));

  // Update engine results in order
  logic [ENG_DEPTH-1:0][LAT_W-1:0] eng_age_q;

  for (genvar i = 0; i < ENG_DEPTH; i++) begin : g_eng_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eng_age_q[i] <= '0;
      end else if (upd_take && eng_wptr_q == 1'(i)) begin
        eng_age_q[i] <= '0;
      end else if (eng_age_q[i] != '1) begin
        eng_age_q[i] <= eng_age_q[i] + LAT_W'(1);
      end
    end
  end

  am_eng_res_due : assume property (@(posedge clk_i)
      eng_cnt_q == '0 || eng_age_q[eng_rptr_q] < LAT_W'(UPD_LAT - 1) || upd_res_valid_i);

  // Ready inputs
  logic fill_req_low_q;
  logic wb_req_low_q;
  logic pred_low_q;
  logic upd_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_req_low_q <= 1'b0;
      wb_req_low_q   <= 1'b0;
      pred_low_q     <= 1'b0;
      upd_low_q      <= 1'b0;
    end else begin
      fill_req_low_q <= !fill_req_ready_i;
      wb_req_low_q   <= !wb_req_ready_i;
      pred_low_q     <= !pred_ready_i;
      upd_low_q      <= !upd_ready_i && eng_cnt_q < 2'(ENG_DEPTH);
    end
  end

  am_fill_req_fair : assume property (@(posedge clk_i) !fill_req_low_q || fill_req_ready_i);
  am_wb_req_fair : assume property (@(posedge clk_i) !wb_req_low_q || wb_req_ready_i);
  am_pred_fair : assume property (@(posedge clk_i) !pred_low_q || pred_ready_i);
  am_upd_fair : assume property (@(posedge clk_i)
      !upd_low_q || upd_ready_i || eng_cnt_q == 2'(ENG_DEPTH));

  // Walks, fences and failed fills are left to the ordering proofs, so every
  // request must end on pred_o or upd_cmd_o.
  am_no_walk : assume property (@(posedge clk_i) !walk_valid_i);
  am_no_fence : assume property (@(posedge clk_i) part_fence_i == '0);
  am_fill_ok : assume property (@(posedge clk_i) !fill_rsp_i.err);

  // ===========================================================================
  // One tracked request
  // ===========================================================================
  // The unit only carries seq, so the request that first carries the chosen
  // value stands for any request, and no later request may carry it.
  logic [SEQ_W-1:0] track_seq;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      track_seq <= track_seq_i;
    end
  end

  logic                    track_take;
  logic                    track_seen_q;
  logic                    track_done_q;
  logic                    track_missed_q;
  logic [      PART_W-1:0] track_part_q;
  logic [   ROW_IDX_W-1:0] track_row_q;
  logic [       AGE_W-1:0] track_age_q;
  logic                    answer_pred;
  logic                    answer_upd;
  logic [             1:0] answers;

  assign track_take = req_valid_i && req_ready && req_i.seq == track_seq;

  am_track_once : assume property (@(posedge clk_i) !(track_take && track_seen_q));
  // Both classes number their events from one count
  am_track_xreq : assume property (@(posedge clk_i) xreq_i.seq != track_seq);

  assign answer_pred = pred_valid && pred_ready_i && pred.seq == track_seq;
  assign answer_upd  = upd_take && upd_cmd.seq == track_seq;
  assign answers     = 2'(answer_pred) + 2'(answer_upd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_seen_q   <= 1'b0;
      track_done_q   <= 1'b0;
      track_missed_q <= 1'b0;
      track_part_q   <= '0;
      track_row_q    <= '0;
      track_age_q    <= '0;
    end else begin
      if (track_take) begin
        track_seen_q <= 1'b1;
        track_part_q <= req_i.part;
        track_row_q  <= req_i.row;
      end
      if (answers != '0) begin
        track_done_q <= 1'b1;
      end
      if (fill_req_take && track_seen_q && !track_done_q
          && fill_req.part == track_part_q && fill_req.row == track_row_q) begin
        track_missed_q <= 1'b1;
      end
      if (track_seen_q && !track_done_q && track_age_q != '1) begin
        track_age_q <= track_age_q + AGE_W'(1);
      end
    end
  end

  // ===========================================================================
  // Progress, no loss and no duplication
  // ===========================================================================
  a_req_answered_once : assert property (@(posedge clk_i)
      !rst_ni || answers == '0 || (answers == 2'd1 && track_seen_q && !track_done_q));
  a_req_held : assert property (@(posedge clk_i)
      !rst_ni || !track_seen_q || track_done_q || part_busy[track_part_q]);
  a_req_progress : assert property (@(posedge clk_i)
      !rst_ni || !track_seen_q || track_done_q || track_age_q < AGE_W'(PROGRESS_BOUND));

  c_req_miss_answered : cover property (@(posedge clk_i) rst_ni && track_done_q && track_missed_q);
`endif

`ifdef MDC_XLAT
  // ===========================================================================
  // One admission a cycle
  // ===========================================================================
  // A metadata prefetch handshaken beside a queue head is dropped at
  // admission. The drop shows on pmu_o a cycle later, and the prefetch
  // chosen by mdpf_seq must then never reach S1.
  logic [SEQ_W-1:0] mdpf_seq;
  logic [SEQ_W-1:0] xtrain_seq;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      mdpf_seq   <= track_pred_seq_i;
      xtrain_seq <= track_xtrain_seq_i;
    end
  end

  logic mdpf_beside;
  logic mdpf_beside_q;
  logic mdpf_seen_q;
  logic mdpf_gone_q;

  assign mdpf_beside = mdpf_take && (req_take || xreq_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mdpf_beside_q <= 1'b0;
      mdpf_seen_q   <= 1'b0;
      mdpf_gone_q   <= 1'b0;
    end else begin
      mdpf_beside_q <= mdpf_beside;
      if (mdpf_take && mdpf_i.seq == mdpf_seq) begin
        mdpf_seen_q <= 1'b1;
        mdpf_gone_q <= mdpf_beside;
      end
    end
  end

  am_mdpf_seq_once : assume property (@(posedge clk_i) !(mdpf_take && mdpf_i.seq == mdpf_seq && mdpf_seen_q));
  am_mdpf_seq_req : assume property (@(posedge clk_i) req_i.seq != mdpf_seq && xreq_i.seq != mdpf_seq);

  a_xlat_one_admission : assert property (@(posedge clk_i) !rst_ni || !(req_take && xreq_take));
  a_xlat_mdpf_dropped : assert property (@(posedge clk_i) !rst_ni || !mdpf_beside_q || pmu.mdpf_drop);
  a_xlat_mdpf_not_in : assert property (@(posedge clk_i)
      !rst_ni || !(mdpf_gone_q && s1_request && u_dut.s1_op.req.seq == mdpf_seq));

  c_xlat_mdpf_beside : cover property (@(posedge clk_i) rst_ni && mdpf_beside && xreq_take);
  c_xlat_data_wait : cover property (@(posedge clk_i) rst_ni && xreq_take && req_valid_i && req_wait_i);

  // ===========================================================================
  // Translation head behind a training of its row
  // ===========================================================================
  // One training of either class is chosen by its seq. It is in the unit
  // from its handshake until its result leaves the write stage, or until it
  // is discarded in S1 or at the pop of its waiter list. A result that
  // yields waits in the held register of the write stage, and leaves at the
  // latest in the cycle the next result arrives.
  logic             xtrain_take;
  logic             xtrain_seen_q;
  logic             xtrain_open_q;
  logic             xtrain_held_q;
  logic [KEY_W-1:0] xtrain_key_q;
  logic             xtrain_result;
  logic             xtrain_discard;
  logic             xtrain_held;
  logic             xtrain_inside;

  assign xtrain_take = (req_take && req_i.seq == xtrain_seq) || (xreq_take && xreq_i.seq == xtrain_seq);

  assign xtrain_result  = upd_res_valid_i && eng_seq_q[eng_rptr_q] == xtrain_seq;
  assign xtrain_discard = (u_dut.s1_discard && s1_request && u_dut.s1_op.req.seq == xtrain_seq)
                        || (u_dut.mh_discard && pop_req.seq == xtrain_seq);
  assign xtrain_held    = xtrain_held_q && u_dut.u_update.held_o;
  assign xtrain_inside  = xtrain_open_q || xtrain_held;

  am_xtrain_req : assume property (@(posedge clk_i)
      !(req_take && req_i.seq == xtrain_seq) || (req_i.op == MD_TRAIN && !xtrain_seen_q));
  am_xtrain_xreq : assume property (@(posedge clk_i)
      !(xreq_take && xreq_i.seq == xtrain_seq) || (xreq_i.op == MD_TRAIN && !xtrain_seen_q));
  am_xtrain_mdpf : assume property (@(posedge clk_i) mdpf_i.seq != xtrain_seq && mdpf_seq != xtrain_seq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xtrain_seen_q <= 1'b0;
      xtrain_open_q <= 1'b0;
      xtrain_held_q <= 1'b0;
      xtrain_key_q  <= '0;
    end else begin
      if (xtrain_take) begin
        xtrain_seen_q <= 1'b1;
        xtrain_open_q <= 1'b1;
        xtrain_key_q  <= req_take ? req_key : xreq_key;
      end else if (xtrain_result || xtrain_discard) begin
        xtrain_open_q <= 1'b0;
      end
      xtrain_held_q <= (xtrain_open_q && xtrain_result) || (xtrain_held && !upd_res_valid_i);
    end
  end

  a_xlat_row_free : assert property (@(posedge clk_i)
      !rst_ni || !(xreq_take && xtrain_inside && xreq_key == xtrain_key_q));

  c_xlat_row_wait : cover property (@(posedge clk_i)
      rst_ni && xreq_valid_i && !xreq_ready && xtrain_inside && xreq_key == xtrain_key_q);
  c_xlat_row_held : cover property (@(posedge clk_i)
      rst_ni && xreq_valid_i && xtrain_held && xreq_key == xtrain_key_q);
  c_xlat_row_after : cover property (@(posedge clk_i)
      rst_ni && xreq_take && xtrain_seen_q && !xtrain_inside && xreq_key == xtrain_key_q);

  // ===========================================================================
  // Translation requests in flight
  // ===========================================================================
  // A prefetch dropped at admission completes in its handshake cycle, so the
  // completions of a cycle are compared with the count including the takes
  // of that cycle.
  a_xlat_done_taken : assert property (@(posedge clk_i)
      !rst_ni || FLIGHT_W'(xlat_done) <= xlat_flight_q + xlat_taken);
  a_xlat_share : assert property (@(posedge clk_i) !rst_ni || xlat_flight_q <= FLIGHT_W'(XSHARE));

  c_xlat_share_full : cover property (@(posedge clk_i) rst_ni && xlat_flight_q == FLIGHT_W'(XSHARE));
`endif

  // Outputs the properties do not use
  logic unused;

  assign unused = ^{mdpf_ready, pred_next_valid, pred_next_idx, pred_valid, pred, upd_row,
                    part_busy, pmu, ls_allow_i, track_pred_seq_i, track_xtrain_seq_i};

endmodule
