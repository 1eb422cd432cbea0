// Store queue checker

`include "tky_lsu_defs.vh"

module tky_sq_sva #(
    parameter N = 48
) (
    input wire                                          clk,
    input wire                                          rst_n,
    input wire [                                 N-1:0] valid_reg,
    input wire [                                 N-1:0] tid_reg,
    input wire [                                 N-1:0] cmt_reg,
    input wire [                                 N-1:0] done_reg,
    input wire [                                 N-1:0] fence_reg,
    input wire [                                 N-1:0] atomic_reg,
    input wire [                                 N-1:0] copied_reg,
    input wire [                               N*N-1:0] age_reg,
    input wire [                                 N-1:0] flush_hit,
    input wire [                                 N-1:0] post_copy_release,
    input wire [                                 N-1:0] fault_release,
    input wire [                                 N-1:0] complete_hot,
    input wire [                `TKY_MAX_THREADS*N-1:0] stage_load_hot,
    input wire [                                 N-1:0] staged_reg,
    input wire                                          s_disp_st_valid,
    input wire [                     `TKY_SQ_IDX_W-1:0] disp_sq_idx,
    input wire [                                   1:0] s_stcmt_valid,
    input wire [                   2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    input wire                                          s_std_valid,
    input wire [                     `TKY_SQ_IDX_W-1:0] s_std_sq_idx,
    input wire                                          rpl_valid,
    input wire                                          rpl_take,
    input wire                                          m_stc_valid,
    input wire [                     `TKY_SQ_IDX_W-1:0] m_stc_sq_idx,
    input wire [                                   3:0] sq_cmt_count_t0,
    input wire [                                   3:0] sq_cmt_count_t1,
    input wire [                  `TKY_MAX_THREADS-1:0] sq2csb_valid,
    input wire [ `TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] sq2csb_line,
    input wire [                `TKY_MAX_THREADS*3-1:0] sq2csb_word,
    input wire [`TKY_MAX_THREADS*2*`TKY_WORD_BYTES-1:0] sq2csb_mask,
    input wire [      `TKY_MAX_THREADS*2*`TKY_XLEN-1:0] sq2csb_data,
    input wire [                  `TKY_MAX_THREADS-1:0] csb2sq_ready,
    input wire [                                 N-1:0] answer_hot,
    input wire                                          s_amo_valid
);

  // Arm the checks once reset has been applied, so random start-up values are not checked
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Widen the entry vectors to the index range
  localparam IDX_RANGE = 1 << `TKY_SQ_IDX_W;
  localparam [`TKY_SQ_IDX_W:0] DEPTH = N[`TKY_SQ_IDX_W:0];
  wire [IDX_RANGE-1:0] valid_wide = {{(IDX_RANGE - N) {1'b0}}, valid_reg};
  wire [IDX_RANGE-1:0] done_wide = {{(IDX_RANGE - N) {1'b0}}, done_reg};
  wire [IDX_RANGE-1:0] fence_wide = {{(IDX_RANGE - N) {1'b0}}, fence_reg | atomic_reg};

  // Count committed entries of one thread
  function automatic [6:0] count_cmt;
    input [N-1:0] valid;
    input [N-1:0] cmt;
    input [N-1:0] tid;
    input thread;
    integer k;
    begin
      count_cmt = 7'd0;
      for (k = 0; k < N; k = k + 1) begin
        if (valid[k] && cmt[k] && (tid[k] == thread)) count_cmt = count_cmt + 7'd1;
      end
    end
  endfunction

  // Dispatch only into a free entry
  a_disp_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_disp_st_valid |-> ({1'b0, disp_sq_idx} < DEPTH) && !valid_wide[disp_sq_idx]);

  // Commit only live, completed stores, fences or atomics
  a_commit0_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_stcmt_valid[0] |-> valid_wide[s_stcmt_sq_idx[0+:`TKY_SQ_IDX_W]] &&
          (done_wide[s_stcmt_sq_idx[0+:`TKY_SQ_IDX_W]] ||
           fence_wide[s_stcmt_sq_idx[0+:`TKY_SQ_IDX_W]]));
  a_commit1_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_stcmt_valid[1] |-> valid_wide[s_stcmt_sq_idx[`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]] &&
          (done_wide[s_stcmt_sq_idx[`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]] ||
           fence_wide[s_stcmt_sq_idx[`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]]));

  // At most eight committed entries per thread
  a_cmt_count_t0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (count_cmt(
      valid_reg, cmt_reg, tid_reg, 1'b0
  ) <= `TKY_CMT_STORE_MAX) && ({3'b000, sq_cmt_count_t0} == count_cmt(
      valid_reg, cmt_reg, tid_reg, 1'b0
  )));
  a_cmt_count_t1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (count_cmt(
      valid_reg, cmt_reg, tid_reg, 1'b1
  ) <= `TKY_CMT_STORE_MAX) && ({3'b000, sq_cmt_count_t1} == count_cmt(
      valid_reg, cmt_reg, tid_reg, 1'b1
  )));

  // Free at most one committed entry per thread and source in a cycle, which the count relies on
  a_release_one_t0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $onehot0(post_copy_release & cmt_reg & ~tid_reg) && $onehot0(fault_release & ~tid_reg));
  a_release_one_t1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $onehot0(post_copy_release & cmt_reg & tid_reg) && $onehot0(fault_release & tid_reg));

  // Flush never removes a committed entry
  a_flush_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)~|(flush_hit & cmt_reg));

  // Release only entries that have been copied and held
  a_post_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ~|(post_copy_release & ~(copied_reg & cmt_reg & staged_reg)));

  // Complete each entry once
  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      complete_hot
  ) && ~|(complete_hot & (done_reg | ~valid_reg)));

  a_stc_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(m_stc_valid));
  a_stc_idx_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_stc_valid |-> !$isunknown(
      m_stc_sq_idx
  ));

  // Store data only for live entries
  a_std_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_std_valid |-> valid_wide[s_std_sq_idx]);

  // Replay take follows the offer
  a_rpl_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rpl_take |-> rpl_valid);

  // Same-thread entries are totally ordered, and committed entries are older than the rest
  function automatic age_consistent;
    input [N-1:0] valid;
    input [N-1:0] tid;
    input [N-1:0] cmt;
    input [N*N-1:0] age;
    integer a;
    integer b;
    begin
      age_consistent = 1'b1;
      for (a = 0; a < N; a = a + 1) begin
        for (b = 0; b < N; b = b + 1) begin
          if ((a != b) && valid[a] && valid[b] && (tid[a] == tid[b])) begin
            if (age[a*N+b] == age[b*N+a]) age_consistent = 1'b0;
            if (cmt[a] && !cmt[b] && !age[b*N+a]) age_consistent = 1'b0;
          end
        end
      end
    end
  endfunction

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) age_consistent(
      valid_reg, tid_reg, cmt_reg, age_reg
  ));

  genvar i;
  genvar t;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      // Stage copies in program order
      for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin : g_stage
        a_stage_in_order :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            stage_load_hot[t*N+i] |->
                (~|(valid_reg & cmt_reg & ~staged_reg & age_reg[i*N+:N] &
                    ~(tid_reg ^ {N{tid_reg[i]}}))));
      end
    end

    // Copy handshake holds until taken
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin : g_copy
      a_copy_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          (sq2csb_valid[t] && !csb2sq_ready[t]) |=>
              (sq2csb_valid[t] &&
               $stable(
          sq2csb_line[t*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]
      ) && $stable(
          sq2csb_word[t*3+:3]
      ) && $stable(
          sq2csb_mask[t*2*`TKY_WORD_BYTES+:2*`TKY_WORD_BYTES]
      ) && $stable(
          sq2csb_data[t*2*`TKY_XLEN+:2*`TKY_XLEN]
      )));
    end
  endgenerate

  // Match an atomic result to at most one waiting atomic
  a_answer_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_amo_valid |-> $onehot0(answer_hot));

  // Reach a completion and a full thread of committed stores
  c_complete :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_stc_valid);
  c_cmt_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) sq_cmt_count_t0 == 4'd8);

endmodule

bind tky_sq tky_sq_sva #(
    .N(SQ_DEPTH)
) u_tky_sq_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .valid_reg        (sq_valid_vec),
    .tid_reg          (sq_tid_vec),
    .cmt_reg          (sq_cmt_vec),
    .done_reg         (ent_done),
    .fence_reg        (u_state.fence_reg),
    .atomic_reg       (ent_atomic),
    .copied_reg       (u_state.copied_reg),
    .age_reg          (ent_age),
    .flush_hit        (u_state.flush_hit),
    .post_copy_release(u_state.post_copy_release),
    .fault_release(u_state.fault_release),
    .complete_hot     (u_state.complete_hot),
    .stage_load_hot   (stage_load_hot),
    .staged_reg       (ent_staged),
    .s_disp_st_valid  (s_disp_st_valid),
    .disp_sq_idx      (disp_sq_idx),
    .s_stcmt_valid    (s_stcmt_valid),
    .s_stcmt_sq_idx   (s_stcmt_sq_idx),
    .s_std_valid      (s_std_valid),
    .s_std_sq_idx     (s_std_sq_idx),
    .rpl_valid        (rpl_valid),
    .rpl_take         (rpl_take),
    .m_stc_valid      (m_stc_valid),
    .m_stc_sq_idx     (m_stc_sq_idx),
    .sq_cmt_count_t0  (sq_cmt_count_t0),
    .sq_cmt_count_t1  (sq_cmt_count_t1),
    .sq2csb_valid     (sq2csb_valid),
    .sq2csb_line      (sq2csb_line),
    .sq2csb_word      (sq2csb_word),
    .sq2csb_mask      (sq2csb_mask),
    .sq2csb_data      (sq2csb_data),
    .csb2sq_ready     (csb2sq_ready),
    .answer_hot       (u_state.atomic_answer_hot),
    .s_amo_valid      (s_amo_valid)
);
