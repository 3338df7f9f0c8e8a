// =============================================================================
// wry_pctab_req.sv : PC-table request queues, share and stamps
// =============================================================================

module wry_pctab_req
  import wry_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         sampled_i,
    input  logic                         pred_done_i,
    input  logic        [    PART_W-1:0] pred_done_part_i,
    input  logic        [   STAMP_W-1:0] pred_done_stamp_i,
    input  logic        [  NUM_PART-1:0] walk_done_i,
    output logic        [   STAMP_W-1:0] stamp_o,
    output logic        [   STAMP_W-1:0] stamp_next_o,
    input  logic                         xlat_i,
    input  logic                         predict_i,
    input  logic                         train_i,
    input  wry_md_req_t                  predict_req_i,
    input  wry_md_req_t                  train_req_i,
    output logic                         predict_push_o,
    output logic                         predict_shed_o,
    output logic                         train_push_o,
    output logic                         train_shed_o,
    output logic        [           1:0] share_shed_o,
    output logic                         md_req_valid_o,
    input  logic                         md_req_ready_i,
    output wry_md_req_t                  md_req_o,
    output logic                         md_req_wait_o,
    output logic        [ REQ_CNT_W-1:0] req_count_o,
    output logic                         xreq_valid_o,
    input  logic                         xreq_ready_i,
    output wry_md_req_t                  xreq_o,
    output logic                         xreq_first_o,
    input  logic      [XSHARE_CNT_W-1:0] xlat_done_i,
    input  logic                         xlat_mdpf_sent_i,
    output logic                         xlat_room_o,
    output logic      [XSHARE_CNT_W-1:0] xlat_inflight_o,
    output logic        [  NUM_PART-1:0] part_busy_o
);

  `include "wry_assert.svh"

  localparam int unsigned TRAIN_RESERVE = 2;
  localparam int unsigned XLAT_AGE      = 32;

  logic predict_push;
  logic train_push;
  logic stamp_ok;

  // ===========================================================================
  // Sampled-mode stamps
  // ===========================================================================
  // Every predict carries a stamp, and a row is stale in the combiner when
  // its stamp differs from stamp_o. Sampled mode makes the stamp due, and the
  // first predict after it takes a new value that no outstanding predict
  // carries. Stamp 0 is never given, so stamp_o reads 0 while due and every
  // row in flight is stale. A predict that finds no free value is shed.
  localparam int unsigned STAMPS = 1 << STAMP_W;
  localparam int unsigned OUTSTANDING_W = 7;

  logic [OUTSTANDING_W-1:0] outstanding_q[NUM_PART][STAMPS];
  logic [      STAMP_W-1:0] stamp_q;
  logic                     stamp_due_q;
  logic [       STAMPS-1:0] stamp_free;
  logic [      STAMP_W-1:0] stamp_new;
  logic                     stamp_new_ok;
  logic [      STAMP_W-1:0] stamp_next;

  always_comb begin
    stamp_new    = '0;
    stamp_new_ok = 1'b0;
    for (int v = STAMPS - 1; v >= 1; v--) begin
      stamp_free[v] = STAMP_W'(v) != stamp_q;
      for (int p = 0; p < NUM_PART; p++) begin
        if (outstanding_q[p][v] != '0) stamp_free[v] = 1'b0;
      end
      if (stamp_free[v]) begin
        stamp_new    = STAMP_W'(v);
        stamp_new_ok = 1'b1;
      end
    end
    stamp_free[0] = 1'b0;
  end

  assign stamp_next   = stamp_due_q ? stamp_new : stamp_q;
  assign stamp_ok     = ~stamp_due_q | stamp_new_ok;
  assign stamp_next_o = stamp_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q     <= STAMP_W'(1);
      stamp_due_q <= 1'b0;
    end else if (sampled_i) begin
      stamp_due_q <= 1'b1;
    end else if (predict_push) begin
      stamp_q     <= stamp_next;
      stamp_due_q <= 1'b0;
    end
  end

  // Outstanding predicts per partition and stamp. A row leaves the count
  // when the metadata cache hands it on, and a completed command clears the
  // partition, whose discarded predicts return no row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PART; p++) begin
        for (int v = 0; v < STAMPS; v++) begin
          outstanding_q[p][v] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        for (int v = 0; v < STAMPS; v++) begin
          logic up;
          logic down;
          up   = predict_push && (predict_req_i.part == PART_W'(p)) &&
                 (stamp_next == STAMP_W'(v));
          down = pred_done_i && (pred_done_part_i == PART_W'(p)) &&
                 (pred_done_stamp_i == STAMP_W'(v));
          if (walk_done_i[p]) begin
            outstanding_q[p][v] <= '0;
          end else if (up && !down) begin
            outstanding_q[p][v] <= outstanding_q[p][v] + 1'b1;
          end else if (down && !up) begin
            outstanding_q[p][v] <= outstanding_q[p][v] - 1'b1;
          end
        end
      end
    end
  end

  assign stamp_o = stamp_due_q ? '0 : stamp_q;

  // ===========================================================================
  // Queue or shed
  // ===========================================================================
  logic [   REQ_CNT_W-1:0] data_count;
  logic [   REQ_CNT_W-1:0] data_free;
  logic                    data_predict_room;
  logic                    data_train_alone;
  logic                    data_train_after;
  logic [XSHARE_CNT_W-1:0] xlat_count_q;
  logic                    share_free_one;
  logic                    share_free_two;
  logic                    share_free_three;
  logic                    predict_room;
  logic                    train_room;

  // Data queue room, with the last entry kept for predicts
  assign data_free         = REQ_CNT_W'(REQ_DEPTH) - data_count;
  assign data_predict_room = data_free != '0;
  assign data_train_alone  = data_free >= REQ_CNT_W'(TRAIN_RESERVE);
  assign data_train_after  = data_free >= REQ_CNT_W'(TRAIN_RESERVE + 1);

  // Places left in the share before the pushes of this cycle
  assign share_free_one    = xlat_count_q < XSHARE_CNT_W'(XSHARE);
  assign share_free_two    = xlat_count_q < XSHARE_CNT_W'(XSHARE - 1);
  assign share_free_three  = xlat_count_q < XSHARE_CNT_W'(XSHARE - 2);

  // Every compare starts from a count flop, and the predict push only
  // selects the training compare after the filter answer.
  assign predict_room   = xlat_i ? share_free_one : data_predict_room;
  assign predict_push   = predict_i & predict_room & stamp_ok;
  assign predict_shed_o = predict_i & ~(predict_room & stamp_ok);

  always_comb begin
    if (xlat_i) begin
      train_room = predict_push ? share_free_two : share_free_one;
    end else begin
      train_room = predict_push ? data_train_after : data_train_alone;
    end
  end

  assign train_push     = train_i & train_room;
  assign train_shed_o   = train_i & ~train_room;
  assign predict_push_o = predict_push;
  assign train_push_o   = train_push;

  // A translation predict that finds the share full is counted as shed by
  // the share even when no stamp is free either.
  logic predict_share_shed;
  logic train_share_shed;

  assign predict_share_shed = xlat_i & predict_i & ~share_free_one;
  assign train_share_shed   = xlat_i & train_shed_o;
  assign share_shed_o       = 2'(predict_share_shed) + 2'(train_share_shed);

  // ===========================================================================
  // Data request queue
  // ===========================================================================
  logic        [         1:0] data_in_valid;
  wry_md_req_t [         1:0] req_in;
  logic        [NUM_PART-1:0] data_busy;

  assign req_in[0] = predict_push ? predict_req_i : train_req_i;
  assign req_in[1] = train_req_i;

  assign data_in_valid[0] = ~xlat_i & (predict_push | train_push);
  assign data_in_valid[1] = ~xlat_i & predict_push & train_push;

  wry_pctab_reqbuf #(
      .DEPTH(REQ_DEPTH),
      .CNT_W(REQ_CNT_W)
  ) u_reqbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_in_valid),
      .in_req_i   (req_in),
      .out_valid_o(md_req_valid_o),
      .out_ready_i(md_req_ready_i),
      .out_o      (md_req_o),
      .count_o    (data_count),
      .part_busy_o(data_busy)
  );

  assign req_count_o = data_count;

  // ===========================================================================
  // Translation request queue
  // ===========================================================================
  // Only requests in flight are queued, so the share bounds the queue.
  logic [             1:0] xlat_in_valid;
  logic [XSHARE_CNT_W-1:0] xlat_queued;
  logic [    NUM_PART-1:0] xlat_busy;

  assign xlat_in_valid[0] = xlat_i & (predict_push | train_push);
  assign xlat_in_valid[1] = xlat_i & predict_push & train_push;

  wry_pctab_reqbuf #(
      .DEPTH(XSHARE),
      .CNT_W(XSHARE_CNT_W)
  ) u_xreqbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (xlat_in_valid),
      .in_req_i   (req_in),
      .out_valid_o(xreq_valid_o),
      .out_ready_i(xreq_ready_i),
      .out_o      (xreq_o),
      .count_o    (xlat_queued),
      .part_busy_o(xlat_busy)
  );

  assign part_busy_o = data_busy | xlat_busy;

  // ===========================================================================
  // Translation requests in flight
  // ===========================================================================
  // A request counts from its push, or a metadata prefetch from its send,
  // until the metadata cache reports it done. Completions leave the count at
  // the edge that ends their cycle.
  logic [1:0]              xlat_push_count;
  logic [XSHARE_CNT_W-1:0] xlat_count_d;

  assign xlat_push_count = 2'(xlat_in_valid[0]) + 2'(xlat_in_valid[1]);
  assign xlat_count_d    = xlat_count_q + XSHARE_CNT_W'(xlat_push_count) +
                           XSHARE_CNT_W'(xlat_mdpf_sent_i) - xlat_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_count_q <= '0;
    end else begin
      xlat_count_q <= xlat_count_d;
    end
  end

  assign xlat_inflight_o = xlat_count_q;

  // Room for a translation metadata prefetch, which wry_pfq uses in the same
  // cycle. Only the key decision arrives late, so a predict that would take
  // a place selects between two compares of the count flop, and a training
  // takes a place whether or not it is queued, because one that is shed
  // finds the share full anyway.
  logic predict_takes;
  logic room_alone;
  logic room_after;

  assign predict_takes = xlat_i & predict_i & stamp_ok;
  assign room_alone    = (xlat_i & train_i) ? share_free_two : share_free_one;
  assign room_after    = (xlat_i & train_i) ? share_free_three : share_free_two;
  assign xlat_room_o   = predict_takes ? room_after : room_alone;

  // ===========================================================================
  // Row order across the two queues
  // ===========================================================================
  // An access pushes into one queue only, so the translation requests queued
  // when a data request is pushed are exactly the older ones. Each data entry
  // keeps a mask of those with its partition and row, and a bit clears when
  // its translation request leaves. The head waits while its mask is not
  // empty. The pointers follow those of the two buffers.
  localparam int unsigned DATA_PTR_W = $clog2(REQ_DEPTH);
  localparam int unsigned XLAT_PTR_W = $clog2(XSHARE);
  localparam int unsigned ROW_KEY_W  = PART_W + ROW_IDX_W;

  logic [ ROW_KEY_W-1:0] xlat_key_q  [XSHARE];
  logic [    XSHARE-1:0] xlat_held_q;
  logic [XLAT_PTR_W-1:0] xlat_wr_ptr_q;
  logic [XLAT_PTR_W-1:0] xlat_rd_ptr_q;
  logic [    XSHARE-1:0] older_q     [REQ_DEPTH];
  logic [DATA_PTR_W-1:0] data_wr_ptr_q;
  logic [DATA_PTR_W-1:0] data_rd_ptr_q;
  logic [           1:0] data_push_count;
  logic                  data_pop;
  logic                  xlat_pop;
  logic [    XSHARE-1:0] xlat_left;
  logic [    XSHARE-1:0] predict_older;
  logic [    XSHARE-1:0] train_older;
  logic [    XSHARE-1:0] older_in    [2];

  assign data_push_count = 2'(data_in_valid[0]) + 2'(data_in_valid[1]);
  assign data_pop        = md_req_valid_o & md_req_ready_i;
  assign xlat_pop        = xreq_valid_o & xreq_ready_i;

  // Translation requests still queued after this cycle
  always_comb begin
    xlat_left = xlat_held_q;
    if (xlat_pop) xlat_left[xlat_rd_ptr_q] = 1'b0;
  end

  // Both requests of the access are compared, and the predict push only
  // selects, to keep the filter answer off the compares.
  always_comb begin
    for (int x = 0; x < XSHARE; x++) begin
      predict_older[x] = xlat_left[x] & (xlat_key_q[x] == {predict_req_i.part, predict_req_i.row});
      train_older[x]   = xlat_left[x] & (xlat_key_q[x] == {train_req_i.part, train_req_i.row});
    end
  end

  assign older_in[0] = predict_push ? predict_older : train_older;
  assign older_in[1] = train_older;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < XSHARE; x++) begin
        xlat_key_q[x] <= '0;
      end
      xlat_held_q   <= '0;
      xlat_wr_ptr_q <= '0;
      xlat_rd_ptr_q <= '0;
    end else begin
      if (xlat_pop) begin
        xlat_rd_ptr_q <= xlat_rd_ptr_q + 1'b1;
      end
      xlat_held_q <= xlat_left;
      if (xlat_in_valid[0]) begin
        xlat_key_q[xlat_wr_ptr_q]  <= {req_in[0].part, req_in[0].row};
        xlat_held_q[xlat_wr_ptr_q] <= 1'b1;
      end
      if (xlat_in_valid[1]) begin
        xlat_key_q[xlat_wr_ptr_q+1'b1]  <= {req_in[1].part, req_in[1].row};
        xlat_held_q[xlat_wr_ptr_q+1'b1] <= 1'b1;
      end
      xlat_wr_ptr_q <= xlat_wr_ptr_q + XLAT_PTR_W'(xlat_push_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < REQ_DEPTH; d++) begin
        older_q[d] <= '0;
      end
      data_wr_ptr_q <= '0;
      data_rd_ptr_q <= '0;
    end else begin
      for (int d = 0; d < REQ_DEPTH; d++) begin
        older_q[d] <= older_q[d] & xlat_left;
      end
      if (data_pop) begin
        older_q[data_rd_ptr_q] <= '0;
        data_rd_ptr_q          <= data_rd_ptr_q + 1'b1;
      end
      if (data_in_valid[0]) begin
        older_q[data_wr_ptr_q] <= older_in[0];
      end
      if (data_in_valid[1]) begin
        older_q[data_wr_ptr_q+1'b1] <= older_in[1];
      end
      data_wr_ptr_q <= data_wr_ptr_q + DATA_PTR_W'(data_push_count);
    end
  end

  assign md_req_wait_o = |older_q[data_rd_ptr_q];

  // Data requests older than each translation request
  // The mirror of the masks above. Each translation entry keeps the queued
  // data requests of its partition and row that were pushed before it, and
  // a bit clears when its data request leaves. A data slot freed and reused
  // in one cycle keeps no stale bit, because the pop clears it from every
  // mask and a data push never sets one.
  logic [ROW_KEY_W-1:0] data_key_q    [REQ_DEPTH];
  logic [REQ_DEPTH-1:0] data_held_q;
  logic [REQ_DEPTH-1:0] newer_q       [   XSHARE];
  logic [REQ_DEPTH-1:0] data_left;
  logic [REQ_DEPTH-1:0] predict_newer;
  logic [REQ_DEPTH-1:0] train_newer;
  logic [REQ_DEPTH-1:0] newer_in      [        2];

  always_comb begin
    data_left = data_held_q;
    if (data_pop) data_left[data_rd_ptr_q] = 1'b0;
  end

  always_comb begin
    for (int d = 0; d < REQ_DEPTH; d++) begin
      predict_newer[d] = data_left[d] & (data_key_q[d] == {predict_req_i.part, predict_req_i.row});
      train_newer[d]   = data_left[d] & (data_key_q[d] == {train_req_i.part, train_req_i.row});
    end
  end

  assign newer_in[0] = predict_push ? predict_newer : train_newer;
  assign newer_in[1] = train_newer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < REQ_DEPTH; d++) begin
        data_key_q[d] <= '0;
      end
      data_held_q <= '0;
    end else begin
      data_held_q <= data_left;
      if (data_in_valid[0]) begin
        data_key_q[data_wr_ptr_q]  <= {req_in[0].part, req_in[0].row};
        data_held_q[data_wr_ptr_q] <= 1'b1;
      end
      if (data_in_valid[1]) begin
        data_key_q[data_wr_ptr_q+1'b1]  <= {req_in[1].part, req_in[1].row};
        data_held_q[data_wr_ptr_q+1'b1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < XSHARE; x++) begin
        newer_q[x] <= '0;
      end
    end else begin
      for (int x = 0; x < XSHARE; x++) begin
        newer_q[x] <= newer_q[x] & data_left;
      end
      if (xlat_pop) begin
        newer_q[xlat_rd_ptr_q] <= '0;
      end
      if (xlat_in_valid[0]) begin
        newer_q[xlat_wr_ptr_q] <= newer_in[0];
      end
      if (xlat_in_valid[1]) begin
        newer_q[xlat_wr_ptr_q+1'b1] <= newer_in[1];
      end
    end
  end

  // Translation head age
  // The count starts in the cycle a request becomes the head and saturates
  // at XLAT_AGE. An aged head goes ahead of the data head unless an older
  // data request of its row is still queued. Both terms are read from flops.
  localparam int unsigned AGE_W = $clog2(XLAT_AGE + 1);

  logic [AGE_W-1:0] xlat_age_q;
  logic             xlat_aged;
  logic             xlat_head_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_age_q <= '0;
    end else if (xlat_pop) begin
      xlat_age_q <= '0;
    end else if (xreq_valid_o && !xlat_aged) begin
      xlat_age_q <= xlat_age_q + 1'b1;
    end
  end

  assign xlat_aged      = xlat_age_q == AGE_W'(XLAT_AGE);
  assign xlat_head_held = |newer_q[xlat_rd_ptr_q];
  assign xreq_first_o   = xreq_valid_o & xlat_aged & ~xlat_head_held;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_predict_before_train, (train_push && predict_i && stamp_ok) |-> predict_push)
  `WRY_ASSERT(a_shed_predict_only_full,
              (predict_shed_o && stamp_ok && !xlat_i) |-> (data_count == REQ_CNT_W'(REQ_DEPTH)))
  `WRY_ASSERT(a_stamp_given, predict_push |-> (stamp_next != '0))
  `WRY_ASSERT(a_stamp_done_known, pred_done_i |-> (pred_done_stamp_i != '0))
  `WRY_ASSERT(a_stamp_no_overflow,
              predict_push |-> (outstanding_q[predict_req_i.part][stamp_next] != '1))
  `WRY_ASSERT(a_stamp_no_underflow,
              (pred_done_i && !walk_done_i[pred_done_part_i]) |->
              (outstanding_q[pred_done_part_i][pred_done_stamp_i] != '0))
  `WRY_ASSERT(a_data_valid_at_start, md_req_valid_o == (data_count != '0))
  `WRY_ASSERT(a_xlat_share_max, 32'(xlat_count_q) <= XSHARE)
  `WRY_ASSERT(a_xlat_share_next,
              (32'(xlat_count_q) + 32'(xlat_push_count) + 32'(xlat_mdpf_sent_i)) <=
              XSHARE + 32'(xlat_done_i))
  `WRY_ASSERT(a_xlat_done_in_flight,
              32'(xlat_done_i) <= 32'(xlat_count_q) + 32'(xlat_mdpf_sent_i))
  `WRY_ASSERT(a_xlat_queue_no_overflow,
              (32'(xlat_queued) + 32'(xlat_push_count) - 32'(xreq_valid_o && xreq_ready_i)) <=
              XSHARE)
  `WRY_ASSERT(a_xlat_queue_in_flight, xlat_queued <= xlat_count_q)
  `WRY_ASSERT(a_xlat_mdpf_room, xlat_mdpf_sent_i |-> xlat_room_o)
  `WRY_ASSERT(a_xlat_room,
              xlat_room_o == ((32'(xlat_count_q) + 32'(xlat_push_count)) < XSHARE))
  `WRY_ASSERT(a_xlat_share_shed,
              (share_shed_o != '0) |->
              (32'(xlat_count_q) + 32'(predict_push) >= XSHARE))
  `WRY_ASSERT(a_data_no_share, !xlat_i |-> ((xlat_push_count == '0) && (share_shed_o == '0)))
  `WRY_ASSERT_KNOWN(a_xlat_done_known, xlat_done_i)
  `WRY_ASSERT_KNOWN(a_xlat_sent_known, xlat_mdpf_sent_i)
  `WRY_ASSERT_KNOWN(a_wait_known, md_req_wait_o)
  `WRY_ASSERT_KNOWN(a_first_known, xreq_first_o)
  `WRY_ASSERT(a_age_idle, !xreq_valid_o |-> (xlat_age_q == '0))
  `WRY_ASSERT(a_holds_not_both, !(md_req_wait_o && xlat_head_held))

`ifndef SYNTHESIS
  // Row order, checked against the seq numbers in the two buffers
  localparam logic [SEQ_W-1:0] SEQ_HALF = SEQ_W'(1) << (SEQ_W - 1);

  logic head_older_xlat;
  logic xlat_head_passes;

  always_comb begin
    head_older_xlat  = 1'b0;
    xlat_head_passes = 1'b0;
    for (int x = 0; x < XSHARE; x++) begin
      if (u_xreqbuf.slot_valid_q[x] && u_xreqbuf.req_q[x].part == md_req_o.part &&
          u_xreqbuf.req_q[x].row == md_req_o.row && (md_req_o.seq - u_xreqbuf.req_q[x].seq) != '0 &&
          (md_req_o.seq - u_xreqbuf.req_q[x].seq) < SEQ_HALF) begin
        head_older_xlat = 1'b1;
      end
    end
    for (int d = 0; d < REQ_DEPTH; d++) begin
      if (u_reqbuf.slot_valid_q[d] && u_reqbuf.req_q[d].part == xreq_o.part &&
          u_reqbuf.req_q[d].row == xreq_o.row && (xreq_o.seq - u_reqbuf.req_q[d].seq) != '0 &&
          (xreq_o.seq - u_reqbuf.req_q[d].seq) < SEQ_HALF) begin
        xlat_head_passes = 1'b1;
      end
    end
  end

  // The head waits exactly while an older translation request of its row is
  // queued, and then the translation head can go first without passing an
  // older data request of its own row.
  `WRY_ASSERT(a_wait_older_xlat, md_req_valid_o |-> (md_req_wait_o == head_older_xlat))
  `WRY_ASSERT(a_wait_xlat_head_first, md_req_wait_o |-> (xreq_valid_o && !xlat_head_passes))
  `WRY_ASSERT(a_wait_empty, !md_req_valid_o |-> !md_req_wait_o)
  `WRY_ASSERT(a_xlat_keys_held, $countones(xlat_held_q) == 32'(xlat_queued))

  // The translation head is held exactly while an older data request of its
  // row is queued, so an aged head never passes one.
  `WRY_ASSERT(a_xlat_held_older_data, xreq_valid_o |-> (xlat_head_held == xlat_head_passes))
  `WRY_ASSERT(a_first_no_pass, xreq_first_o |-> !xlat_head_passes)
  `WRY_ASSERT(a_data_keys_held, data_held_q == u_reqbuf.slot_valid_q)
`endif

endmodule
