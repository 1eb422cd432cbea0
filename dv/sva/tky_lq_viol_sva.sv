// Violation search checker

`include "tky_lsu_defs.vh"

// Bound at the top level, because it follows each load from the pipes into the record
module tky_lq_viol_sva #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   srch_valid,
    input logic [                 `TKY_TID_W-1:0] srch_tid,
    input logic [                 `TKY_ROB_W-1:0] srch_rob,
    input logic [              `TKY_SQ_IDX_W-1:0] srch_sq_idx,
    input logic [             `TKY_PA_WORD_W-1:0] srch_pa0,
    input logic [            `TKY_WORD_BYTES-1:0] srch_mask0,
    input logic [             `TKY_PA_WORD_W-1:0] srch_pa1,
    input logic [            `TKY_WORD_BYTES-1:0] srch_mask1,
    input logic                                   srch_two_words,
    input logic [                   LQ_DEPTH-1:0] tid_vec,
    input logic [        LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    input logic [                   LQ_DEPTH-1:0] exec_vec,
    input logic [                   LQ_DEPTH-1:0] lq_freed,
    input logic [    LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa0,
    input logic [   LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask0,
    input logic [    LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa1,
    input logic [   LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask1,
    input logic [                   LQ_DEPTH-1:0] exec_split,
    input logic [                   LQ_DEPTH-1:0] exec_fwd0,
    input logic [        LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob0,
    input logic [                   LQ_DEPTH-1:0] exec_fwd1,
    input logic [        LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob1,
    input logic [                            1:0] stg_e2_valid,
    input logic [               2*`TKY_TID_W-1:0] stg_e2_tid,
    input logic [               2*`TKY_ROB_W-1:0] stg_e2_rob,
    input logic [            2*`TKY_LQ_IDX_W-1:0] stg_e2_lq_idx,
    input logic [           2*`TKY_PA_WORD_W-1:0] stg_e2_pa,
    input logic [          2*`TKY_WORD_BYTES-1:0] stg_e2_mask,
    input logic [                            1:0] stg_e3_valid,
    input logic [               2*`TKY_TID_W-1:0] stg_e3_tid,
    input logic [               2*`TKY_ROB_W-1:0] stg_e3_rob,
    input logic [            2*`TKY_LQ_IDX_W-1:0] stg_e3_lq_idx,
    input logic [           2*`TKY_PA_WORD_W-1:0] stg_e3_pa,
    input logic [          2*`TKY_WORD_BYTES-1:0] stg_e3_mask,
    input logic [                            1:0] stg_e3_fwd,
    input logic [            2*`TKY_SQ_IDX_W-1:0] stg_e3_fwd_idx,
    input logic [                   SQ_DEPTH-1:0] sq_cmt_vec,
    input logic [        SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,
    input logic [           `TKY_MAX_THREADS-1:0] viol_cand_valid,
    input logic [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] viol_cand_rob,
    input logic [                            1:0] m_ldres_valid,
    input logic [            2*`TKY_LQ_IDX_W-1:0] m_ldres_lq_idx,
    input logic [             2*`TKY_FAULT_W-1:0] m_ldres_fault,
    input logic                                   m_stc_valid,
    input logic [                 `TKY_TID_W-1:0] m_stc_tid,
    input logic [              `TKY_SQ_IDX_W-1:0] m_stc_sq_idx
);

  localparam int ROB_W = `TKY_ROB_W;
  localparam int PA_W = `TKY_PA_WORD_W;
  localparam int MASK_W = `TKY_WORD_BYTES;
  localparam int SQ_IDX_W = `TKY_SQ_IDX_W;
  localparam int IDX_W = `TKY_LQ_IDX_W;
  localparam int INDEX_SPAN = 1 << IDX_W;

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  function automatic logic is_younger(input logic [ROB_W-1:0] rob, input logic [ROB_W-1:0] base);
    logic [ROB_W-1:0] distance;
    distance = rob - base;
    return distance != '0 && !distance[ROB_W-1];
  endfunction

  function automatic logic hits_store(input logic [PA_W-1:0] pa, input logic [MASK_W-1:0] mask,
                                      input logic [PA_W-1:0] pa0, input logic [MASK_W-1:0] mask0,
                                      input logic [PA_W-1:0] pa1, input logic [MASK_W-1:0] mask1,
                                      input logic two);
    return (pa == pa0 && (mask & mask0) != '0) || (two && pa == pa1 && (mask & mask1) != '0);
  endfunction

  // Work out which loads the current store must catch
  logic [INDEX_SPAN-1:0] must_record;
  logic [INDEX_SPAN-1:0] must_stage;
  logic [INDEX_SPAN-1:0] e2_unsafe;
  logic [ROB_W-1:0] must_rob[INDEX_SPAN];

  logic last_valid;
  logic [`TKY_TID_W-1:0] last_tid;
  logic [ROB_W-1:0] last_rob;
  logic [PA_W-1:0] last_pa0;
  logic [MASK_W-1:0] last_mask0;
  logic [PA_W-1:0] last_pa1;
  logic [MASK_W-1:0] last_mask1;
  logic last_two;
  logic [SQ_IDX_W-1:0] last_sq_idx;

  always_comb begin
    must_record = '0;
    must_stage  = '0;
    e2_unsafe   = '0;
    for (int i = 0; i < INDEX_SPAN; i++) must_rob[i] = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      logic part0;
      logic part1;
      must_rob[i] = rob_vec[i*ROB_W+:ROB_W];
      part0 = hits_store(
        exec_pa0[i*PA_W+:PA_W],
        exec_mask0[i*MASK_W+:MASK_W],
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      ) && !(exec_fwd0[i] && is_younger(
        exec_fwd_rob0[i*ROB_W+:ROB_W], srch_rob
      ));
      part1 = exec_split[i] && hits_store(
        exec_pa1[i*PA_W+:PA_W],
        exec_mask1[i*MASK_W+:MASK_W],
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      ) && !(exec_fwd1[i] && is_younger(
        exec_fwd_rob1[i*ROB_W+:ROB_W], srch_rob
      ));
      must_record[i] = srch_valid && exec_vec[i] && tid_vec[i] == srch_tid &&
          is_younger(rob_vec[i*ROB_W+:ROB_W], srch_rob) && (part0 || part1);
    end
    for (int p = 0; p < 2; p++) begin
      logic [SQ_IDX_W-1:0] source;
      logic source_young;
      logic [IDX_W-1:0] entry;
      source = stg_e3_fwd_idx[p*SQ_IDX_W+:SQ_IDX_W];
      source_young = stg_e3_fwd[p] && !sq_cmt_vec[source] &&
          is_younger(sq_rob_vec[source*ROB_W+:ROB_W], srch_rob);
      entry = stg_e3_lq_idx[p*IDX_W+:IDX_W];
      if (srch_valid && stg_e3_valid[p] && stg_e3_tid[p] == srch_tid && is_younger(
              stg_e3_rob[p*ROB_W+:ROB_W], srch_rob
          ) && !source_young && hits_store(
              stg_e3_pa[p*PA_W+:PA_W],
              stg_e3_mask[p*MASK_W+:MASK_W],
              srch_pa0,
              srch_mask0,
              srch_pa1,
              srch_mask1,
              srch_two_words
          ))
        must_stage[entry] = 1'b1;
      entry = stg_e2_lq_idx[p*IDX_W+:IDX_W];
      if (stg_e2_valid[p] && ((srch_valid && stg_e2_tid[p] == srch_tid && is_younger(
              stg_e2_rob[p*ROB_W+:ROB_W], srch_rob
          ) && hits_store(
              stg_e2_pa[p*PA_W+:PA_W],
              stg_e2_mask[p*MASK_W+:MASK_W],
              srch_pa0,
              srch_mask0,
              srch_pa1,
              srch_mask1,
              srch_two_words
          )) || (last_valid && stg_e2_tid[p] == last_tid && is_younger(
              stg_e2_rob[p*ROB_W+:ROB_W], last_rob
          ) && hits_store(
              stg_e2_pa[p*PA_W+:PA_W],
              stg_e2_mask[p*MASK_W+:MASK_W],
              last_pa0,
              last_mask0,
              last_pa1,
              last_mask1,
              last_two
          ))))
        e2_unsafe[entry] = 1'b1;
    end
  end

  // Remember the store and the loads it must catch
  logic [INDEX_SPAN-1:0] caught_reg;
  logic [`TKY_TID_W-1:0] caught_tid_reg;
  logic [INDEX_SPAN-1:0] unsafe_reg;
  logic [INDEX_SPAN-1:0] unsafe_late_reg;
  logic [INDEX_SPAN-1:0] exec_last_reg;
  logic [INDEX_SPAN-1:0] exec_wide;

  always_comb begin
    exec_wide = '0;
    exec_wide[LQ_DEPTH-1:0] = exec_vec;
  end

  always @(posedge clk) begin
    last_valid <= rst_n && srch_valid;
    last_tid <= srch_tid;
    last_rob <= srch_rob;
    last_pa0 <= srch_pa0;
    last_mask0 <= srch_mask0;
    last_pa1 <= srch_pa1;
    last_mask1 <= srch_mask1;
    last_two <= srch_two_words;
    last_sq_idx <= srch_sq_idx;
    caught_reg <= must_record | must_stage;
    caught_tid_reg <= srch_tid;
    unsafe_reg <= e2_unsafe;
    unsafe_late_reg <= unsafe_reg;
    exec_last_reg <= exec_wide;
  end

  // Name every executed overlapping load, or an older one, in the cycle after the search. A
  // load removed in the search cycle still shows in exec_vec for a cycle, beside its lq_freed.
  for (genvar i = 0; i < LQ_DEPTH; i++) begin : g_entry
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
                     caught_reg[i] && exec_vec[i] && !lq_freed[i] |->
                     viol_cand_valid[caught_tid_reg] &&
                     !is_younger(
        viol_cand_rob[caught_tid_reg*ROB_W+:ROB_W], rob_vec[i*ROB_W+:ROB_W]
    ))
    else $error("lq_viol: overlapping executed load %0d missed by the search", i);

    // Keep a load that met a store in E2 from reaching the record on that pass
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
                     unsafe_late_reg[i] |-> !(exec_vec[i] && !exec_last_reg[i]))
    else $error("lq_viol: load %0d completed after meeting a resolving store in E2", i);
  end

  // Keep every load result in the record
  for (genvar p = 0; p < 2; p++) begin : g_result
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
                     m_ldres_valid[p] && m_ldres_fault[p*`TKY_FAULT_W+:`TKY_FAULT_W] ==
                     `TKY_FAULT_NONE |-> exec_wide[m_ldres_lq_idx[p*IDX_W+:IDX_W]])
    else $error("lq_viol: load result on pipe %0d without an executed-load record", p);
  end

  // Complete a store no earlier than the cycle after its violation pick
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
                   m_stc_valid |->
                   !(srch_valid && srch_tid == m_stc_tid && srch_sq_idx == m_stc_sq_idx) &&
                   !(last_valid && last_tid == m_stc_tid && last_sq_idx == m_stc_sq_idx))
  else $error("lq_viol: store completed before its violation pick");

endmodule

bind tky_lsu tky_lq_viol_sva #(
    .THREADS (THREADS),
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
) u_tky_lq_viol_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .srch_valid     (srch_valid),
    .srch_tid       (srch_tid),
    .srch_rob       (srch_rob),
    .srch_sq_idx    (aw_sq_idx),
    .srch_pa0       (srch_pa0),
    .srch_mask0     (srch_mask0),
    .srch_pa1       (srch_pa1),
    .srch_mask1     (srch_mask1),
    .srch_two_words (srch_two_words),
    .tid_vec        (lq_tid_vec),
    .rob_vec        (lq_rob_vec),
    .exec_vec       (exec_vec),
    .exec_pa0       (exec_pa0),
    .exec_mask0     (exec_mask0),
    .exec_pa1       (exec_pa1),
    .exec_mask1     (exec_mask1),
    .lq_freed       (lq_freed),
    .exec_split     (exec_split),
    .exec_fwd0      (exec_fwd0),
    .exec_fwd_rob0  (exec_fwd_rob0),
    .exec_fwd1      (exec_fwd1),
    .exec_fwd_rob1  (exec_fwd_rob1),
    .stg_e2_valid   (stg_e2_valid),
    .stg_e2_tid     (stg_e2_tid),
    .stg_e2_rob     (stg_e2_rob),
    .stg_e2_lq_idx  (stg_e2_lq_idx),
    .stg_e2_pa      (stg_e2_pa),
    .stg_e2_mask    (stg_e2_mask),
    .stg_e3_valid   (stg_e3_valid),
    .stg_e3_tid     (stg_e3_tid),
    .stg_e3_rob     (stg_e3_rob),
    .stg_e3_lq_idx  (stg_e3_lq_idx),
    .stg_e3_pa      (stg_e3_pa),
    .stg_e3_mask    (stg_e3_mask),
    .stg_e3_fwd     (stg_e3_fwd),
    .stg_e3_fwd_idx (stg_e3_fwd_idx),
    .sq_cmt_vec     (sq_cmt_vec),
    .sq_rob_vec     (sq_rob_vec),
    .viol_cand_valid(viol_cand_valid),
    .viol_cand_rob  (viol_cand_rob),
    .m_ldres_valid  (m_ldres_valid),
    .m_ldres_lq_idx (m_ldres_lq_idx),
    .m_ldres_fault  (m_ldres_fault),
    .m_stc_valid    (m_stc_valid),
    .m_stc_tid      (m_stc_tid),
    .m_stc_sq_idx   (m_stc_sq_idx)
);
