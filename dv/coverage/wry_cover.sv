// =============================================================================
// wry_cover.sv : review cover points bound into wry_top
// =============================================================================

module wry_cover
  import wry_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  import "DPI-C" function void wry_cov_write(input string path);

  // ===========================================================================
  // Views of the units
  // ===========================================================================
  logic        md_take;
  wry_md_req_t md_req;
  logic        s1_valid;
  wry_mdc_op_t s1_op;
  logic        walk_flush;
  logic        reads_out;
  logic        writes_out;
  logic        writes_out_q;
  logic        sampled;
  logic        shed;

  assign md_take    = wry_top.u_mdc.req_valid_i && wry_top.u_mdc.req_ready_o;
  assign md_req     = wry_top.u_mdc.req_i;
  assign s1_valid   = wry_top.u_mdc.s1_valid;
  assign s1_op      = wry_top.u_mdc.s1_op;
  assign walk_flush = wry_top.u_mdc.u_walk.state_q != '0
                    && wry_top.u_mdc.u_walk.cmd_q.kind == WALK_FLUSH;
  assign reads_out  = wry_top.u_mdmem.rd_busy_q != '0;
  assign writes_out = wry_top.u_mdmem.wr_busy_q != '0;
  assign sampled    = wry_top.u_thr.sampled_q;
  assign shed       = wry_top.pmu_pctab.shed_predict || wry_top.pmu_pctab.shed_train
                      || wry_top.pmu_pctab.shed_train_new;

  // Sampled without reset, so that the first edge in reset still sees the
  // writes that were outstanding before it.
  always @(posedge clk_i) begin
    writes_out_q <= writes_out;
  end

  // ===========================================================================
  // Rows untouched for 16 decay epochs or more
  // ===========================================================================
  // The request stamps count decay epochs modulo 16, so the absolute count is
  // rebuilt from their steps and kept per row at its last training.
  localparam int unsigned KEY_W = PART_W + ROW_IDX_W;

  int unsigned epoch_abs;
  logic [EPOCH_W-1:0] epoch_last;
  int unsigned trained_at[bit [KEY_W-1:0]];
  logic stale_read;

  always @(posedge clk_i) begin
    stale_read <= 1'b0;
    if (!rst_ni) begin
      trained_at.delete();
      epoch_abs  <= 0;
      epoch_last <= '0;
    end else if (md_take && md_req.op != MD_MDPF) begin
      automatic int unsigned now = epoch_abs + 32'(EPOCH_W'(md_req.epoch - epoch_last));
      automatic bit [KEY_W-1:0] key = {md_req.part, md_req.row};

      epoch_abs  <= now;
      epoch_last <= md_req.epoch;
      if (trained_at.exists(key) && now - trained_at[key] >= 16) begin
        stale_read <= 1'b1;
      end
      if (md_req.op == MD_TRAIN) begin
        trained_at[key] = now;
      end
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_replay_queue_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
      &wry_top.u_mdc.u_miss.wslot_valid_q);

  c_key_own_successor : cover property (@(posedge clk_i) disable iff (!rst_ni)
      md_take && md_req.op == MD_TRAIN && md_req.succ[0] == md_req.pc.key_line);

  c_train_fill_outstanding : cover property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && s1_op.kind == MDC_OP_REQ && s1_op.req.op == MD_TRAIN && wry_top.u_mdc.mh_wait
      && wry_top.u_mdc.mh_lk_hit);

  c_row_untouched_16_epochs : cover property (@(posedge clk_i) disable iff (!rst_ni) stale_read);

  c_flush_fills_writes : cover property (@(posedge clk_i) disable iff (!rst_ni)
      walk_flush && reads_out && writes_out);

  c_reset_writes_pending : cover property (@(posedge clk_i) !rst_ni && writes_out_q);

  c_shed : cover property (@(posedge clk_i) disable iff (!rst_ni) shed);

  c_sampled_entry : cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(sampled));

  c_sampled_exit : cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(sampled));

  // ===========================================================================
  // Coverage data at the end of a run
  // ===========================================================================
  string path;

  final begin
    if ($value$plusargs("wry_cov_file=%s", path)) wry_cov_write(path);
  end

endmodule

bind wry_top wry_cover u_wry_cover (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
