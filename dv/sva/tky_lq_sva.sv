// Load queue assertions

`include "tky_lsu_defs.vh"

module tky_lq_sva #(
    parameter LQ_DEPTH = 64
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                1:0] s_disp_ld_valid,
    input logic [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,
    input logic [                1:0] rec_valid,
    input logic [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    input logic [                1:0] rec_valid_reg,
    input logic [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx_reg,
    input logic [                1:0] wb_valid_reg,
    input logic [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx_reg,
    input logic [                1:0] wb_park_reg,
    input logic [  2*`TKY_PARK_W-1:0] wb_cause_reg,
    input logic [2*`TKY_LQ_IDX_W-1:0] wb_wait_reg,
    input logic                       mshr_fill_valid,
    input logic [`TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input logic                       walk_done_valid,
    input logic [`TKY_WALK_IDX_W-1:0] walk_done_id,
    input logic [                1:0] s_ldcmt_valid,
    input logic [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input logic [       LQ_DEPTH-1:0] kill_port,
    input logic [       LQ_DEPTH-1:0] release_port,
    input logic [       LQ_DEPTH-1:0] lq_freed,
    input logic [                2:0] state_port     [LQ_DEPTH]
);

  localparam int INDEX_SPAN = 1 << `TKY_LQ_IDX_W;

  // Pad entry views to the index range
  logic [           2:0] state_reg[INDEX_SPAN];
  logic [INDEX_SPAN-1:0] kill_vec;

  always_comb begin
    for (int i = 0; i < INDEX_SPAN; i++) begin
      state_reg[i] = (i < LQ_DEPTH) ? state_port[i] : 3'd0;
      kill_vec[i]  = (i < LQ_DEPTH) ? kill_port[i] : 1'b0;
    end
  end

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_FLIGHT = 3'd2;
  localparam logic [2:0] ST_DONE = 3'd5;

  function automatic logic [`TKY_LQ_IDX_W-1:0] slot_idx(input logic [2*`TKY_LQ_IDX_W-1:0] bus,
                                                        input int slot);
    return bus[slot*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
  endfunction

  // Dispatch writes free entries only
  a_disp0_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    s_disp_ld_valid[0] |-> state_reg[slot_idx(
      disp_ld_lq_idx, 0
  )] == ST_FREE);
  a_disp1_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    s_disp_ld_valid[1] |-> state_reg[slot_idx(
      disp_ld_lq_idx, 1
  )] == ST_FREE);
  a_disp_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) &s_disp_ld_valid |-> slot_idx(
      disp_ld_lq_idx, 0
  ) != slot_idx(
      disp_ld_lq_idx, 1
  ));

  // Issue records land on dispatched, unissued entries, or on an entry dispatched in the same cycle
  function automatic logic dispatched_now(input logic [`TKY_LQ_IDX_W-1:0] idx);
    return (s_disp_ld_valid[0] && slot_idx(disp_ld_lq_idx, 0) == idx) ||
        (s_disp_ld_valid[1] && slot_idx(disp_ld_lq_idx, 1) == idx);
  endfunction

  a_rec0_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rec_valid[0] && !kill_vec[slot_idx(
      rec_lq_idx, 0
  )] |-> state_reg[slot_idx(
      rec_lq_idx, 0
  )] == ST_WAIT || state_reg[slot_idx(
      rec_lq_idx, 0
  )] == ST_FREE && dispatched_now(
      slot_idx(rec_lq_idx, 0)
  ));
  a_rec1_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rec_valid[1] && !kill_vec[slot_idx(
      rec_lq_idx, 1
  )] |-> state_reg[slot_idx(
      rec_lq_idx, 1
  )] == ST_WAIT || state_reg[slot_idx(
      rec_lq_idx, 1
  )] == ST_FREE && dispatched_now(
      slot_idx(rec_lq_idx, 1)
  ));

  // Keep a recorded entry waiting for its E1 check
  a_rec0_check_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rec_valid_reg[0] && !kill_vec[slot_idx(
      rec_lq_idx_reg, 0
  )] |-> state_reg[slot_idx(
      rec_lq_idx_reg, 0
  )] == ST_WAIT);
  a_rec1_check_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rec_valid_reg[1] && !kill_vec[slot_idx(
      rec_lq_idx_reg, 1
  )] |-> state_reg[slot_idx(
      rec_lq_idx_reg, 1
  )] == ST_WAIT);

  // Writebacks belong to loads in flight
  a_wb0_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    wb_valid_reg[0] && state_reg[slot_idx(
      wb_lq_idx_reg, 0
  )] != ST_FREE |-> state_reg[slot_idx(
      wb_lq_idx_reg, 0
  )] == ST_FLIGHT);
  a_wb1_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    wb_valid_reg[1] && state_reg[slot_idx(
      wb_lq_idx_reg, 1
  )] != ST_FREE |-> state_reg[slot_idx(
      wb_lq_idx_reg, 1
  )] == ST_FLIGHT);

  // A park meeting its wake event in the same cycle is not lost
  localparam logic [2:0] ST_READY = 3'd4;

  function automatic logic park_meets_event(
      input int slot, input logic [1:0] valid, input logic [1:0] park,
      input logic [2*`TKY_PARK_W-1:0] cause, input logic [2*`TKY_LQ_IDX_W-1:0] wait_idx,
      input logic fill_valid, input logic [`TKY_MSHR_IDX_W-1:0] fill_idx, input logic walk_valid,
      input logic [`TKY_WALK_IDX_W-1:0] walk_id);
    logic [`TKY_PARK_W-1:0] c;
    logic [`TKY_MSHR_IDX_W-1:0] w;
    c = cause[slot*`TKY_PARK_W+:`TKY_PARK_W];
    w = wait_idx[slot*`TKY_LQ_IDX_W+:`TKY_MSHR_IDX_W];
    return valid[slot] && park[slot] &&
      ((c == `TKY_PARK_MISS && fill_valid && w == fill_idx) ||
       (c == `TKY_PARK_TLB && walk_valid && w[`TKY_WALK_IDX_W-1:0] == walk_id));
  endfunction

  a_wb0_bypass :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) park_meets_event(
      0,
      wb_valid_reg,
      wb_park_reg,
      wb_cause_reg,
      wb_wait_reg,
      mshr_fill_valid,
      mshr_fill_idx,
      walk_done_valid,
      walk_done_id
  ) && state_reg[slot_idx(
      wb_lq_idx_reg, 0
  )] == ST_FLIGHT && !kill_vec[slot_idx(
      wb_lq_idx_reg, 0
  )] && !s_ldcmt_valid[0] && !s_ldcmt_valid[1] |=> state_reg[$past(
      slot_idx(wb_lq_idx_reg, 0)
  )] == ST_READY);
  a_wb1_bypass :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) park_meets_event(
      1,
      wb_valid_reg,
      wb_park_reg,
      wb_cause_reg,
      wb_wait_reg,
      mshr_fill_valid,
      mshr_fill_idx,
      walk_done_valid,
      walk_done_id
  ) && state_reg[slot_idx(
      wb_lq_idx_reg, 1
  )] == ST_FLIGHT && !kill_vec[slot_idx(
      wb_lq_idx_reg, 1
  )] && !s_ldcmt_valid[0] && !s_ldcmt_valid[1] |=> state_reg[$past(
      slot_idx(wb_lq_idx_reg, 1)
  )] == ST_READY);

  // Commits free completed loads
  a_cmt0_done :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    s_ldcmt_valid[0] |-> state_reg[slot_idx(
      s_ldcmt_lq_idx, 0
  )] inside {ST_DONE, ST_FLIGHT});
  a_cmt1_done :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    s_ldcmt_valid[1] |-> state_reg[slot_idx(
      s_ldcmt_lq_idx, 1
  )] inside {ST_DONE, ST_FLIGHT});

  // Flushed entries are gone in the next cycle
  genvar gi;
  generate
    for (gi = 0; gi < LQ_DEPTH; gi++) begin : g_entry
      a_kill_frees :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        kill_vec[gi] |=> state_reg[gi] == ST_FREE);
      a_release_live :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        release_port[gi] |-> state_reg[gi] != ST_FREE);
      a_freed_next :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        release_port[gi] |=> lq_freed[gi] && state_reg[gi] == ST_FREE);
      a_freed_only_after_release :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        !release_port[gi] |=> !lq_freed[gi]);
    end
  endgenerate

endmodule

bind tky_lq_entry tky_lq_sva #(
    .LQ_DEPTH(LQ_DEPTH)
) u_tky_lq_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_disp_ld_valid(s_disp_ld_valid),
    .disp_ld_lq_idx (disp_ld_lq_idx),
    .rec_valid      (rec_valid),
    .rec_lq_idx     (rec_lq_idx),
    .rec_valid_reg  (rec_valid_reg),
    .rec_lq_idx_reg (rec_lq_idx_reg),
    .wb_valid_reg   (wb_valid_reg),
    .wb_lq_idx_reg  (wb_lq_idx_reg),
    .wb_park_reg    (wb_park_reg),
    .wb_cause_reg   (wb_cause_reg),
    .wb_wait_reg    (wb_wait_reg),
    .mshr_fill_valid(mshr_fill_valid),
    .mshr_fill_idx  (mshr_fill_idx),
    .walk_done_valid(walk_done_valid),
    .walk_done_id   (walk_done_id),
    .s_ldcmt_valid  (s_ldcmt_valid),
    .s_ldcmt_lq_idx (s_ldcmt_lq_idx),
    .kill_port      (kill_vec),
    .release_port   (release_vec),
    .lq_freed       (lq_freed),
    .state_port     (state_reg)
);
