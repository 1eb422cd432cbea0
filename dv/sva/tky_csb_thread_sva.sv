// CSB thread checker

`include "tky_lsu_defs.vh"

module tky_csb_thread_sva #(
    parameter E = 6
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [               E-1:0] valid_reg,
    input wire [             E*2-1:0] state_reg,
    input wire [             E*E-1:0] age_reg,
    input wire [               E-1:0] wait_reg,
    input wire [               E-1:0] free_hot,
    input wire                        copy_valid,
    input wire                        copy_ready,
    input wire                        drain_valid,
    input wire [  `TKY_CSB_IDX_W-1:0] drain_csb_idx,
    input wire [`TKY_LINE_ADDR_W-1:0] drain_line,
    input wire [ `TKY_LINE_BYTES-1:0] drain_mask,
    input wire [  `TKY_LINE_BITS-1:0] drain_data,
    input wire                        drain_take,
    input wire                        done_valid,
    input wire [  `TKY_CSB_IDX_W-1:0] done_csb_idx,
    input wire                        retry_valid,
    input wire [  `TKY_CSB_IDX_W-1:0] retry_csb_idx,
    input wire                        error_valid,
    input wire [  `TKY_CSB_IDX_W-1:0] error_csb_idx
);

  // Arm the checks once reset has been applied, so random start-up values are not checked
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam [1:0] ST_QUEUED = 2'd0;
  localparam [1:0] ST_SENT = 2'd1;
  localparam [1:0] ST_WRITTEN = 2'd2;

  // True when every valid entry older than idx is in one of the allowed states
  function automatic older_in;
    input [E-1:0] valid;
    input [E*2-1:0] state;
    input [E*E-1:0] age;
    input [`TKY_CSB_IDX_W-1:0] idx;
    input allow_sent;
    integer k;
    begin
      older_in = 1'b1;
      for (k = 0; k < E; k = k + 1) begin
        if (valid[k] && age[idx*E+k]) begin
          if (!((state[k*2+:2] == ST_WRITTEN) || (allow_sent && (state[k*2+:2] == ST_SENT)))) begin
            older_in = 1'b0;
          end
        end
      end
    end
  endfunction

  // Entries of the thread are totally ordered
  function automatic age_consistent;
    input [E-1:0] valid;
    input [E*E-1:0] age;
    integer x;
    integer y;
    begin
      age_consistent = 1'b1;
      for (x = 0; x < E; x = x + 1) begin
        for (y = 0; y < E; y = y + 1) begin
          if ((x != y) && valid[x] && valid[y] && (age[x*E+y] == age[y*E+x])) begin
            age_consistent = 1'b0;
          end
        end
      end
    end
  endfunction

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) age_consistent(
      valid_reg, age_reg
  ));

  // Offer holds until taken, unless a retry rewinds it
  // The control pipe takes nothing from the thread in a retry cycle
  a_no_take_on_retry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) retry_valid |-> !drain_take);

  a_drain_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (drain_valid && !drain_take && !retry_valid) |=>
          (drain_valid && $stable(
      drain_csb_idx
  ) && $stable(
      drain_line
  ) && $stable(
      drain_mask
  ) && $stable(
      drain_data
  )));

  a_drain_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(drain_valid));
  a_drain_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drain_valid |-> !$isunknown(
      {drain_csb_idx, drain_line}
  ));

  // Drains leave in order
  a_take_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (drain_valid && drain_take) |->
          (valid_reg[drain_csb_idx] && (state_reg[drain_csb_idx*2+:2] == ST_QUEUED) &&
           older_in(
      valid_reg, state_reg, age_reg, drain_csb_idx, 1'b1
  )));

  // Each drain is written exactly once, in order
  a_done_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done_valid |-> (valid_reg[done_csb_idx] && (state_reg[done_csb_idx*2+:2] == ST_SENT)));
  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done_valid |-> older_in(
      valid_reg, state_reg, age_reg, done_csb_idx, 1'b0
  ));
  a_error_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      error_valid |-> (valid_reg[error_csb_idx] &&
                       (((state_reg[error_csb_idx*2+:2] == ST_QUEUED) && wait_reg[error_csb_idx]) ||
                        (state_reg[error_csb_idx*2+:2] == ST_SENT))));
  a_retry_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      retry_valid |-> (valid_reg[retry_csb_idx] &&
                       (state_reg[retry_csb_idx*2+:2] == ST_SENT)));
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(done_valid && error_valid && (done_csb_idx == error_csb_idx)) &&
      !(done_valid && retry_valid && (done_csb_idx == retry_csb_idx)));

  // Free one written entry at a time
  a_free_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(free_hot));

  // Copy accepted only with a free entry
  a_copy_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (copy_valid && copy_ready) |-> !(&valid_reg));

  // Reach a full buffer and a retry
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) &valid_reg);
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) retry_valid);

endmodule

bind tky_csb_thread tky_csb_thread_sva #(
    .E(`TKY_CSB_PER_THREAD)
) u_tky_csb_thread_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_reg    (valid_reg),
    .state_reg    (state_reg),
    .age_reg      (age_reg),
    .wait_reg     (wait_reg),
    .free_hot     (free_hot),
    .copy_valid   (copy_valid),
    .copy_ready   (copy_ready),
    .drain_valid  (drain_valid),
    .drain_csb_idx(drain_csb_idx),
    .drain_line   (drain_line),
    .drain_mask   (drain_mask),
    .drain_data   (drain_data),
    .drain_take   (drain_take),
    .done_valid   (done_valid),
    .done_csb_idx (done_csb_idx),
    .retry_valid  (retry_valid),
    .retry_csb_idx(retry_csb_idx),
    .error_valid  (error_valid),
    .error_csb_idx(error_csb_idx)
);
