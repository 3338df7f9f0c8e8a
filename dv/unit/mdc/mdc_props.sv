// =============================================================================
// mdc_props.sv : request progress and accounting checks
// =============================================================================

module mdc_props
  import wry_pkg::*;
#(
  parameter int unsigned PROGRESS_BOUND = 4096
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         req_valid_i,
  input logic                         req_ready_o,
  input wry_md_req_t                  req_i,
  input logic                         pred_valid_o,
  input logic                         pred_ready_i,
  input wry_pred_rsp_t                pred_o,
  input logic                         upd_valid_o,
  input logic                         upd_ready_i,
  input wry_upd_cmd_t                 upd_cmd_o,
  input logic          [NUM_PART-1:0] part_busy_o,
  input logic                         s1_discard,
  input wry_mdc_op_t                  s1_op,
  input logic                         mh_discard,
  input wry_md_req_t                  pop_req,
  input logic                         upd_res_valid_i,
  input logic                         out_load,
  input wry_mdc_out_e                 out_kind,
  input logic                         fr_load,
  input logic                         install_now,
  input logic                         fr_kept
);

  localparam int unsigned SEQS    = 1 << SEQ_W;
  localparam int unsigned ORDER   = PROGRESS_BOUND;
  localparam int unsigned ORDER_W = $clog2(ORDER);
  localparam int unsigned COUNT_W = 16;

  // ===========================================================================
  // Answers of this cycle
  // ===========================================================================
  logic             take;
  logic             answer_pred;
  logic             answer_upd;
  logic             answer_s1_drop;
  logic             answer_pop_drop;
  logic [SEQ_W-1:0] s1_seq;

  assign take            = req_valid_i && req_ready_o;
  assign answer_pred     = pred_valid_o && pred_ready_i;
  assign answer_upd      = upd_valid_o && upd_ready_i;
  assign answer_s1_drop  = s1_discard && s1_op.req.op != MD_MDPF;
  assign answer_pop_drop = mh_discard;
  assign s1_seq          = s1_op.req.seq;

  // ===========================================================================
  // Requests in flight by seq
  // ===========================================================================
  logic                             open_q      [SEQS];
  logic          [      PART_W-1:0] part_q      [SEQS];
  logic          [            31:0] start_q     [SEQS];
  logic          [NUM_PART-1:0][COUNT_W-1:0] open_count_q;
  logic          [NUM_PART-1:0][COUNT_W-1:0] open_count;
  logic          [            31:0] cycle_q;
  logic          [            31:0] worst_q;

  // Admission order, used only to find the oldest open request
  logic [  SEQ_W-1:0] order_q[ORDER];
  logic [ ORDER_W:0]           head_q;
  logic [ ORDER_W:0]           tail_q;
  logic [ SEQ_W-1:0]           oldest;
  logic                        oldest_open;

  assign oldest      = order_q[head_q[ORDER_W-1:0]];
  assign oldest_open = head_q != tail_q && open_q[oldest];

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      open_count[p] = open_count_q[p] + COUNT_W'(take && req_i.part == PART_W'(p))
                    - COUNT_W'(answer_pred && part_q[pred_o.seq] == PART_W'(p))
                    - COUNT_W'(answer_upd && part_q[upd_cmd_o.seq] == PART_W'(p))
                    - COUNT_W'(answer_s1_drop && part_q[s1_seq] == PART_W'(p))
                    - COUNT_W'(answer_pop_drop && part_q[pop_req.seq] == PART_W'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SEQS; s++) begin
        open_q[s] <= 1'b0;
      end
      open_count_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      cycle_q      <= '0;
    end else begin
      automatic logic [ORDER_W:0] head = head_q;

      cycle_q      <= cycle_q + 32'd1;
      open_count_q <= open_count;

      // Closing
      if (answer_pred) open_q[pred_o.seq] <= 1'b0;
      if (answer_upd) open_q[upd_cmd_o.seq] <= 1'b0;
      if (answer_s1_drop) open_q[s1_seq] <= 1'b0;
      if (answer_pop_drop) open_q[pop_req.seq] <= 1'b0;

      // Opening
      if (take) begin
        open_q[req_i.seq]            <= 1'b1;
        part_q[req_i.seq]            <= req_i.part;
        start_q[req_i.seq]           <= cycle_q;
        order_q[tail_q[ORDER_W-1:0]] <= req_i.seq;
        tail_q                       <= tail_q + 1'b1;
      end

      // Answered requests leave the head of the order
      while (head != tail_q && !open_q[order_q[head[ORDER_W-1:0]]]) begin
        head = head + 1'b1;
      end
      head_q <= head;
    end
  end

  // Longest time to an answer, kept across resets for the closing line
  initial worst_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni && answer_pred && cycle_q - start_q[pred_o.seq] > worst_q) begin
      worst_q <= cycle_q - start_q[pred_o.seq];
    end else if (rst_ni && answer_upd && cycle_q - start_q[upd_cmd_o.seq] > worst_q) begin
      worst_q <= cycle_q - start_q[upd_cmd_o.seq];
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  logic [2:0] answers_same;

  assign answers_same = 3'(answer_pred && answer_upd && pred_o.seq == upd_cmd_o.seq)
                      + 3'(answer_s1_drop && answer_pop_drop && s1_seq == pop_req.seq)
                      + 3'(answer_pred && answer_s1_drop && pred_o.seq == s1_seq)
                      + 3'(answer_upd && answer_s1_drop && upd_cmd_o.seq == s1_seq)
                      + 3'(answer_pred && answer_pop_drop && pred_o.seq == pop_req.seq)
                      + 3'(answer_upd && answer_pop_drop && upd_cmd_o.seq == pop_req.seq);

  // The testbench must not reuse a seq that is still open
  a_req_seq_fresh : assert property (@(posedge clk_i) disable iff (!rst_ni) !(take && open_q[req_i.seq]))
    else $error("assertion a_req_seq_fresh failed");

  a_req_answered_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
      answers_same == '0
      && (!answer_pred || open_q[pred_o.seq])
      && (!answer_upd || open_q[upd_cmd_o.seq])
      && (!answer_s1_drop || open_q[s1_seq])
      && (!answer_pop_drop || open_q[pop_req.seq]))
    else $error("assertion a_req_answered_once failed");

  for (genvar p = 0; p < NUM_PART; p++) begin : g_part
    a_req_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_count_q[p] == '0 || part_busy_o[p])
      else $error("assertion a_req_held failed for partition %0d", p);
  end

  a_req_progress : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !oldest_open || cycle_q - start_q[oldest] < PROGRESS_BOUND)
    else $error("assertion a_req_progress failed for seq %0d", oldest);

  a_req_order_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !take || (tail_q - head_q) < (ORDER_W + 1)'(ORDER))
    else $error("assertion a_req_order_room failed");

  // ===========================================================================
  // Fill order
  // ===========================================================================
  // A fill is written once, by its fill operation or by its installing
  // training, and a fill still cached at its release has been written.
  logic install_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_seen_q <= 1'b0;
    end else if (fr_load) begin
      install_seen_q <= 1'b0;
    end else if (install_now) begin
      install_seen_q <= 1'b1;
    end
  end

  a_fill_one_install : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(install_now && install_seen_q) && !(fr_kept && !install_now && !install_seen_q))
    else $error("assertion a_fill_one_install failed");

  // Trainings are counted per row as they are taken and as they end. A
  // predict must wait for every training of its row taken before it, so the
  // end count of the row must reach the take count seen by the predict.
  localparam int unsigned ENG_SLOTS = 16;

  typedef logic [PART_W+ROW_IDX_W-1:0] row_key_t;

  int unsigned            train_taken   [row_key_t];
  int unsigned            train_ended   [row_key_t];
  int unsigned            pred_need_q   [SEQS];
  row_key_t               seq_key_q     [SEQS];
  logic                   seq_train_q   [SEQS];
  logic       [SEQ_W-1:0] eng_seq_q     [ENG_SLOTS];
  logic       [      3:0] eng_head_q;
  logic       [      3:0] eng_tail_q;
  logic                   s1_request;
  logic                   pred_answer;
  row_key_t               s1_key;

  assign s1_request  = s1_op.kind == MDC_OP_REQ || s1_op.kind == MDC_OP_REPLAY;
  assign pred_answer = out_load && out_kind == MDC_OUT_PRED && s1_request;
  assign s1_key      = {s1_op.req.part, s1_op.req.row};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_taken.delete();
      train_ended.delete();
      eng_head_q <= '0;
      eng_tail_q <= '0;
    end else begin
      // Training ends
      if (upd_res_valid_i) begin
        if (seq_train_q[eng_seq_q[eng_head_q]]) begin
          train_ended[seq_key_q[eng_seq_q[eng_head_q]]] += 1;
        end
        eng_head_q <= eng_head_q + 4'd1;
      end
      if (answer_s1_drop && seq_train_q[s1_seq]) begin
        train_ended[seq_key_q[s1_seq]] += 1;
      end
      if (answer_pop_drop && seq_train_q[pop_req.seq]) begin
        train_ended[seq_key_q[pop_req.seq]] += 1;
      end

      if (answer_upd) begin
        eng_seq_q[eng_tail_q] <= upd_cmd_o.seq;
        eng_tail_q            <= eng_tail_q + 4'd1;
      end

      // Request takes
      if (take) begin
        seq_key_q[req_i.seq]   <= {req_i.part, req_i.row};
        seq_train_q[req_i.seq] <= req_i.op == MD_TRAIN;
        pred_need_q[req_i.seq] <= train_taken[{req_i.part, req_i.row}];
        if (req_i.op == MD_TRAIN) begin
          train_taken[{req_i.part, req_i.row}] += 1;
        end
      end
    end
  end

  a_fill_held_training : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pred_answer || train_ended[s1_key] >= pred_need_q[s1_op.req.seq])
    else $error("assertion a_fill_held_training failed for seq %0d", s1_op.req.seq);

  final begin
    $display("mdc_props: longest request %0d cycles, bound %0d", worst_q, PROGRESS_BOUND);
  end

endmodule

bind wry_mdc mdc_props u_mdc_props (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .req_valid_i    ((req_valid_i && req_ready_o) || (xreq_valid_i && xreq_ready_o)),
  .req_ready_o    (1'b1),
  .req_i          ((req_valid_i && req_ready_o) ? req_i : xreq_i),
  .pred_valid_o   (pred_valid_o),
  .pred_ready_i   (pred_ready_i),
  .pred_o         (pred_o),
  .upd_valid_o    (upd_valid_o),
  .upd_ready_i    (upd_ready_i),
  .upd_cmd_o      (upd_cmd_o),
  .part_busy_o    (part_busy_o),
  .s1_discard     (s1_discard),
  .s1_op          (s1_op),
  .mh_discard     (mh_discard),
  .pop_req        (wry_md_req_t'(u_miss.u_wait_ram.mem[u_miss.pop_idx])),
  .upd_res_valid_i(upd_res_valid_i),
  .out_load       (out_load),
  .out_kind       (out_kind),
  .fr_load        (u_miss.fr_load_dram || u_miss.fr_load_wb),
  .install_now    ((u_lookup.fill_done_o && s1_wr) || (u_lookup.ifq_push && u_lookup.s1_install)),
  .fr_kept        (u_miss.fr_release && u_miss.fr_filled_q
                    && u_lookup.valid_q[u_miss.mshr_key_q[u_miss.fr_mshr_q][MDC_SET_W-1:0]][u_miss.fr_way_q])
);
