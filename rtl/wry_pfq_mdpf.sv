// =============================================================================
// wry_pfq_mdpf.sv : key lookups and metadata prefetch requests
// =============================================================================

module wry_pfq_mdpf
  import wry_pkg::*;
#(
    parameter bit MDPF_EN = 1'b1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // The unit reads only its own configuration fields.
    // verilator lint_off UNUSEDSIGNAL
    input  wry_cfg_t                     cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [NUM_PART-1:0] part_fence_i,
    input  logic                         issue_valid_i,
    input  wry_pf_t                      issue_pf_i,
    input  logic          [   SEQ_W-1:0] issue_seq_i,
    input  logic                         xlat_issue_valid_i,
    input  wry_pf_t                      xlat_issue_pf_i,
    input  logic          [   SEQ_W-1:0] xlat_issue_seq_i,
    input  logic                         xlat_room_i,
    output logic                         flt_query_valid_o,
    input  logic                         flt_query_ready_i,
    output wry_flt_hash_t                flt_query_o,
    input  logic                         flt_member_valid_i,
    input  logic                         flt_member_i,
    output logic                         mdpf_valid_o,
    input  logic                         mdpf_ready_i,
    output wry_md_req_t                  mdpf_o,
    output logic                         sent_o,
    output logic          [         1:0] drop_o,
    output logic                         share_drop_o
);

  `include "wry_assert.svh"

  localparam int unsigned LOOKUP_DEPTH = 4;
  localparam int unsigned LOOKUP_IDX_W = $clog2(LOOKUP_DEPTH);
  localparam int unsigned LOOKUP_CNT_W = LOOKUP_IDX_W + 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WAIT_W = 8;

  typedef struct packed {
    logic             xlat;
    wry_pf_t          pf;
    logic [SEQ_W-1:0] seq;
  } lookup_t;

  typedef struct packed {
    logic                 xlat;
    logic [PART_W-1:0]    part;
    logic                 ns;
    logic [ROW_IDX_W-1:0] row;
    logic [KEY_TAG_W-1:0] key_tag;
    logic [SEQ_W-1:0]     seq;
  } out_t;

  // ===========================================================================
  // Pending lookups
  // ===========================================================================
  lookup_t [LOOKUP_DEPTH-1:0]             lookup_q;
  logic    [LOOKUP_DEPTH-1:0][WAIT_W-1:0] wait_q;
  logic    [LOOKUP_IDX_W-1:0]             lookup_rd_q;
  logic    [LOOKUP_IDX_W-1:0]             lookup_wr_q;
  logic    [LOOKUP_CNT_W-1:0]             lookup_count_q;

  logic    [    NUM_PART-1:0]             part_off;
  logic                                   push;
  logic                                   push_ok;
  logic                                   push_in;
  logic                                   xlat_push;
  logic                                   xlat_push_ok;
  logic                                   xlat_push_in;
  logic    [LOOKUP_CNT_W-1:0]             kept;
  logic                                   head_valid;
  logic                                   head_off;
  logic                                   head_expired;
  logic                                   grant;
  logic                                   expire;
  logic                                   skip;
  logic                                   pop;
  logic                                   room;

  logic                                   inflight_q;
  lookup_t                                inflight_line_q;

  out_t    [   OUT_DEPTH-1:0]             out_q;
  logic    [   OUT_DEPTH-1:0]             out_off_q;
  logic                                   out_rd_q;
  logic                                   out_wr_q;
  logic    [   OUT_CNT_W-1:0]             out_count_q;
  logic                                   out_push;
  logic                                   out_pop;
  logic                                   out_head_valid;
  logic                                   out_head_off;

  // A row of a disabled or fenced partition is never read ahead, because its
  // mapping may change before the partition is enabled again. Lookups of such
  // a partition are dropped. Later a fence is left to the cache, which counts
  // the discard, but a disabled partition is checked up to the port, because
  // its invalidate can complete while a prefetch still waits here.
  assign part_off = ~cfg_i.part_en | part_fence_i;

  assign push = MDPF_EN && cfg_i.mdpf_en && issue_valid_i && !part_off[issue_pf_i.part];
  assign xlat_push = MDPF_EN && cfg_i.mdpf_en && xlat_issue_valid_i &&
                     !part_off[xlat_issue_pf_i.part];
  assign head_valid = lookup_count_q != '0;
  assign head_off = part_off[lookup_q[lookup_rd_q].pf.part];
  assign head_expired = wait_q[lookup_rd_q] >= cfg_i.mdpf_wait;
  assign room = (OUT_CNT_W'(out_count_q) + OUT_CNT_W'(inflight_q)) < OUT_CNT_W'(OUT_DEPTH);

  assign flt_query_valid_o = head_valid && !head_off && !head_expired && room;
  assign flt_query_o = wry_flt_hash(
      lookup_q[lookup_rd_q].pf.line,
      lookup_q[lookup_rd_q].pf.part,
      lookup_q[lookup_rd_q].pf.ns,
      lookup_q[lookup_rd_q].xlat
  );

  assign grant = flt_query_valid_o && flt_query_ready_i;
  assign skip = head_valid && head_off;
  assign expire = head_valid && !head_off && head_expired;
  assign pop = grant || expire || skip;
  assign push_ok = (lookup_count_q != LOOKUP_CNT_W'(LOOKUP_DEPTH)) || pop;
  assign push_in = push && push_ok;

  // Translation lookup after the data lookup of the same cycle
  assign kept = lookup_count_q - LOOKUP_CNT_W'(pop) + LOOKUP_CNT_W'(push_in);
  assign xlat_push_ok = kept < LOOKUP_CNT_W'(LOOKUP_DEPTH);
  assign xlat_push_in = xlat_push && xlat_push_ok;

  always_ff @(posedge clk_i) begin
    if (push_in) begin
      lookup_q[lookup_wr_q] <= '{xlat: 1'b0, pf: issue_pf_i, seq: issue_seq_i};
    end
    if (xlat_push_in) begin
      lookup_q[lookup_wr_q+LOOKUP_IDX_W'(push_in)] <= '{
          xlat: 1'b1,
          pf: xlat_issue_pf_i,
          seq: xlat_issue_seq_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q         <= '0;
      lookup_rd_q    <= '0;
      lookup_wr_q    <= '0;
      lookup_count_q <= '0;
    end else begin
      for (int i = 0; i < LOOKUP_DEPTH; i++) begin
        if (wait_q[i] != '1) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
      if (push_in) begin
        wait_q[lookup_wr_q] <= '0;
      end
      if (xlat_push_in) begin
        wait_q[lookup_wr_q+LOOKUP_IDX_W'(push_in)] <= '0;
      end
      lookup_rd_q    <= lookup_rd_q + LOOKUP_IDX_W'(pop);
      lookup_wr_q    <= lookup_wr_q + LOOKUP_IDX_W'(push_in) + LOOKUP_IDX_W'(xlat_push_in);
      lookup_count_q <= kept + LOOKUP_CNT_W'(xlat_push_in);
    end
  end

  // ===========================================================================
  // Filter answer, one cycle after the grant
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      inflight_line_q <= lookup_q[lookup_rd_q];
    end
  end

  assign out_push = inflight_q && flt_member_valid_i && flt_member_i &&
                    cfg_i.part_en[inflight_line_q.pf.part];

  // ===========================================================================
  // Request queue towards the metadata cache
  // ===========================================================================
  out_t out_new;

  assign out_new.xlat = inflight_line_q.xlat;
  assign out_new.part = inflight_line_q.pf.part;
  assign out_new.ns = inflight_line_q.pf.ns;
  assign out_new.row = wry_row_index(
      inflight_line_q.pf.line,
      inflight_line_q.pf.ns,
      inflight_line_q.xlat,
      cfg_i.part_size[inflight_line_q.pf.part]
  );
  assign out_new.key_tag = wry_key_tag(
      inflight_line_q.pf.line, inflight_line_q.pf.ns, inflight_line_q.xlat
  );
  assign out_new.seq = inflight_line_q.seq;

  assign out_head_valid = out_count_q != '0;
  assign out_head_off = !cfg_i.part_en[out_q[out_rd_q].part] || out_off_q[out_rd_q];
  assign out_pop = out_head_valid && (out_head_off || mdpf_ready_i);

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_q[out_wr_q] <= out_new;
    end
  end

  // A prefetch whose partition is disabled in any cycle while it waits is
  // discarded at the head, also after the partition is enabled again. Its
  // row index was taken under a SIZE that may have changed meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_off_q <= '0;
    end else begin
      for (int slot = 0; slot < OUT_DEPTH; slot++) begin
        logic waiting;
        waiting = (out_count_q == OUT_CNT_W'(OUT_DEPTH)) ||
                  ((out_count_q != '0) && (out_rd_q == slot[0]));
        if (out_push && (out_wr_q == slot[0])) begin
          out_off_q[slot] <= 1'b0;
        end else if (waiting && !cfg_i.part_en[out_q[slot].part]) begin
          out_off_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rd_q    <= 1'b0;
      out_wr_q    <= 1'b0;
      out_count_q <= '0;
    end else begin
      out_rd_q    <= out_rd_q ^ out_pop;
      out_wr_q    <= out_wr_q ^ out_push;
      out_count_q <= out_count_q + OUT_CNT_W'(out_push) - OUT_CNT_W'(out_pop);
    end
  end

  always_comb begin
    mdpf_o         = '0;
    mdpf_o.xlat    = out_q[out_rd_q].xlat;
    mdpf_o.op      = MD_MDPF;
    mdpf_o.part    = out_q[out_rd_q].part;
    mdpf_o.ns      = out_q[out_rd_q].ns;
    mdpf_o.row     = out_q[out_rd_q].row;
    mdpf_o.key_tag = out_q[out_rd_q].key_tag;
    mdpf_o.seq     = out_q[out_rd_q].seq;
  end

  // The share of the translation class is known late in the cycle, so it
  // gates only the valid. A translation prefetch that the cache would take
  // while the share is full is dropped instead of sent.
  logic out_share_full;

  assign out_share_full = out_q[out_rd_q].xlat && !xlat_room_i;
  assign mdpf_valid_o = out_head_valid && !out_head_off && !out_share_full;
  assign sent_o = mdpf_valid_o && mdpf_ready_i;
  assign share_drop_o = out_head_valid && !out_head_off && out_share_full && mdpf_ready_i;
  assign drop_o = 2'(expire || skip) + 2'(push && !push_ok) + 2'(xlat_push && !xlat_push_ok);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(mdpf_answer_expected, flt_member_valid_i |-> inflight_q)
  `WRY_ASSERT(mdpf_answer_in_time, inflight_q |-> flt_member_valid_i)
  `WRY_ASSERT(mdpf_out_room, out_push |-> (out_count_q < OUT_CNT_W'(OUT_DEPTH)) || out_pop)
  `WRY_ASSERT(mdpf_lookup_bound,
              (kept + LOOKUP_CNT_W'(xlat_push_in)) <= LOOKUP_CNT_W'(LOOKUP_DEPTH))
  `WRY_ASSERT(mdpf_share_held, (mdpf_valid_o && mdpf_o.xlat) |-> xlat_room_i)
  `WRY_ASSERT(mdpf_part_on, mdpf_valid_o |-> cfg_i.part_en[mdpf_o.part])

  // The request is withdrawn when its partition is disabled or the share is
  // full, which the cache allows because it samples the request only in the
  // cycle it takes it.
  `WRY_ASSERT(mdpf_req_stable, (mdpf_valid_o && !mdpf_ready_i) |=> ((mdpf_valid_o && $stable
                               (mdpf_o)) || out_head_off || out_share_full))

endmodule
