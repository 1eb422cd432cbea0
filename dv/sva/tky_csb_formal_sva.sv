// CSB forwarding checker

`include "tky_lsu_defs.vh"

module tky_csb_formal_sva #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Copies from the SQ
    input wire [                  `TKY_MAX_THREADS-1:0] sq2csb_valid,
    input wire [ `TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] sq2csb_line,
    input wire [                `TKY_MAX_THREADS*3-1:0] sq2csb_word,
    input wire [`TKY_MAX_THREADS*2*`TKY_WORD_BYTES-1:0] sq2csb_mask,
    input wire [      `TKY_MAX_THREADS*2*`TKY_XLEN-1:0] sq2csb_data,
    input wire [                  `TKY_MAX_THREADS-1:0] csb2sq_ready,

    // Forward search
    input wire [                      1:0] fwd_e1_valid,
    input wire [         2*`TKY_TID_W-1:0] fwd_e1_tid,
    input wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    input wire [    2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,
    input wire [                 2*`TKY_MAX_THREADS-1:0] fwd_cand,
    input wire [      2*`TKY_MAX_THREADS*`TKY_PPN_W-1:0] fwd_ppn,
    input wire [                 2*`TKY_MAX_THREADS-1:0] fwd_covers,
    input wire [      2*`TKY_MAX_THREADS*`TKY_XLEN-1:0] fwd_data,
    input wire [2*`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] fwd_csb_idx,

    // Drains and their results
    input wire [               `TKY_MAX_THREADS-1:0] drain_valid,
    input wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] drain_csb_idx,
    input wire [               `TKY_MAX_THREADS-1:0] drain_take,
    input wire                                       drain_done_valid,
    input wire [                     `TKY_TID_W-1:0] drain_done_tid,
    input wire [                 `TKY_CSB_IDX_W-1:0] drain_done_csb_idx,
    input wire                                       drain_retry_valid,
    input wire [                     `TKY_TID_W-1:0] drain_retry_tid,
    input wire [                 `TKY_CSB_IDX_W-1:0] drain_retry_csb_idx,
    input wire                                       drain_error_valid,
    input wire [                     `TKY_TID_W-1:0] drain_error_tid,
    input wire [                 `TKY_CSB_IDX_W-1:0] drain_error_csb_idx
);

  localparam LINE_W = `TKY_LINE_ADDR_W;
  localparam PPN_W = `TKY_PPN_W;
  localparam WB = `TKY_WORD_BYTES;
  localparam VA_W = `TKY_PAGE_OFF_W - 3;
  localparam SET_W = `TKY_PAGE_OFF_W - 6;
  localparam IDX_W = `TKY_CSB_IDX_W;
  localparam XLEN = `TKY_XLEN;
  localparam TID_W = `TKY_TID_W;
  localparam T = `TKY_MAX_THREADS;

  reg reset_seen;
  reg armed;

  initial reset_seen = 1'b0;
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    armed <= reset_seen && rst_n;
  end

  // Candidates of a thread whose E1 held no load of that thread on the pipe must be empty
  reg [1:0] e2_valid;
  reg [2*TID_W-1:0] e2_tid;
  reg [1:0] other_ok;

  always @(posedge clk) begin
    e2_valid <= rst_n ? fwd_e1_valid : 2'b00;
    e2_tid   <= fwd_e1_tid;
  end

  always @* begin : check_threads
    integer p;
    integer t;
    reg own;

    for (p = 0; p < 2; p = p + 1) begin
      other_ok[p] = 1'b1;
      for (t = 0; t < T; t = t + 1) begin
        own = e2_valid[p] && (e2_tid[p*TID_W+:TID_W] == t[TID_W-1:0]);
        if (!own && (fwd_cand[p*T+t] || (fwd_ppn[(p*T+t)*PPN_W+:PPN_W] != {PPN_W{1'b0}}) ||
                     (fwd_data[(p*T+t)*XLEN+:XLEN] != {XLEN{1'b0}}) ||
                     (fwd_csb_idx[(p*T+t)*IDX_W+:IDX_W] != {IDX_W{1'b0}})))
          other_ok[p] = 1'b0;
      end
    end
  end

`ifndef FORMAL
  // Watch the first word that thread 0 copies after reset
  wire [`TKY_TID_W-1:0] watch_tid = 1'b0;
  reg  [    LINE_W-1:0] watch_line;
  reg  [           2:0] watch_word;
  reg                   watch_set;

  wire                  watch_on = watch_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_set <= 1'b0;
    end else if (!watch_set && sq2csb_valid[0] && csb2sq_ready[0]) begin
      watch_set  <= 1'b1;
      watch_line <= sq2csb_line[0+:LINE_W];
      watch_word <= sq2csb_word[0+:3];
    end
  end

  // Keep the last value each byte of the watched word was copied with
  reg [  WB-1:0] written;
  reg [WB*8-1:0] latest;
  reg            set_touched;
  reg [  WB-1:0] copy_bytes;
  reg [WB*8-1:0] copy_values;
  reg            copy_set;

  always @* begin : watch_copy
    integer b;
    reg [LINE_W-1:0] line;
    reg [2:0] word;
    reg [2*WB-1:0] mask;
    reg [2*WB*8-1:0] data;
    reg fire;
    reg [LINE_W-1:0] watched_line;
    reg [2:0] watched_word;

    // Record the copy that starts the watch as well, because a load may find its entry before a
    // later copy to the same bytes reaches the buffer
    fire = rst_n && sq2csb_valid[watch_tid] && csb2sq_ready[watch_tid];
    line = sq2csb_line[watch_tid*LINE_W+:LINE_W];
    word = sq2csb_word[watch_tid*3+:3];
    mask = sq2csb_mask[watch_tid*2*WB+:2*WB];
    data = sq2csb_data[watch_tid*2*WB*8+:2*WB*8];
    copy_bytes = {WB{1'b0}};
    copy_values = data[0+:WB*8];
    watched_line = watch_on ? watch_line : line;
    watched_word = watch_on ? watch_word : word;
    copy_set = fire && watch_on && (line[0+:SET_W] == watch_line[0+:SET_W]);
    if (fire && (line == watched_line) && (word == watched_word)) begin
      copy_bytes  = mask[0+:WB];
      copy_values = data[0+:WB*8];
    end else if (fire && watch_on && (line == watch_line) && (word + 3'd1 == watch_word) &&
                 (word != 3'd7)) begin
      copy_bytes  = mask[WB+:WB];
      copy_values = data[WB*8+:WB*8];
    end
  end

  always @(posedge clk) begin : follow_copies
    integer b;

    if (!rst_n) begin
      written     <= {WB{1'b0}};
      set_touched <= 1'b0;
    end else begin
      if (copy_set || !watch_on) set_touched <= 1'b1;
      for (b = 0; b < WB; b = b + 1) begin
        if (copy_bytes[b]) begin
          written[b] <= 1'b1;
          latest[b*8+:8] <= copy_values[b*8+:8];
        end
      end
    end
  end

  // Take a snapshot of the watched word for each load in E1
  reg [     1:0] e2_watch;
  reg [  WB-1:0] e2_mask   [0:1];
  reg [  WB-1:0] e2_written[0:1];
  reg [WB*8-1:0] e2_latest [0:1];
  reg [     1:0] e2_fresh;

  always @(posedge clk) begin : snapshot
    integer p;

    for (p = 0; p < 2; p = p + 1) begin
      e2_watch[p] <= rst_n && watch_on && fwd_e1_valid[p] && (fwd_e1_tid[p*`TKY_TID_W+:`TKY_TID_W] == watch_tid) &&
          (fwd_e1_va[p*VA_W+:VA_W] == {watch_line[0+:SET_W], watch_word});
      e2_fresh[p] <= !set_touched && !copy_set;
      e2_mask[p] <= fwd_e1_mask[p*WB+:WB];
      e2_written[p] <= written;
      e2_latest[p] <= latest;
    end
  end

  // Check the forwarded bytes against the copies before E1 or up to E2
  reg [1:0] data_ok;
  reg [1:0] none_ok;

  always @* begin : check_forward
    integer p;
    integer b;
    reg [7:0] value;

    value = 8'd0;
    for (p = 0; p < 2; p = p + 1) begin
      data_ok[p] = 1'b1;
      none_ok[p] = 1'b1;

      // A load on the watched line forwards when the candidate covers its bytes
      if (e2_watch[p] && fwd_cand[p*T+watch_tid] && fwd_covers[p*T+watch_tid] &&
          (fwd_ppn[(p*T+watch_tid)*PPN_W+:PPN_W] == watch_line[SET_W+:PPN_W])) begin
        // Skip bytes last copied before the watch started
        for (b = 0; b < WB; b = b + 1) begin
          value = fwd_data[(p*T+watch_tid)*XLEN+b*8+:8];
          if (e2_mask[p][b] && (e2_written[p][b] || written[b]) &&
              !((e2_written[p][b] && (value == e2_latest[p][b*8+:8])) ||
                (written[b] && (value == latest[b*8+:8]))))
            data_ok[p] = 1'b0;
        end
      end
      if (e2_watch[p] && e2_fresh[p] && fwd_cand[p*T+watch_tid]) none_ok[p] = 1'b0;
    end
  end

`endif

`ifdef FORMAL

  reg [1:0] start_count = 2'd0;
  always @(posedge clk) if (start_count != 2'd3) start_count <= start_count + 2'd1;
  always @(*) assume (rst_n == (start_count != 2'd0));
  always @(*) assert ((start_count == 2'd0) || reset_seen);
  always @(*) assert ((start_count < 2'd2) || armed);

  always @(*) begin
    if (armed) begin
      assert (other_ok[0]);
      assert (other_ok[1]);
    end
  end

  always @(*) begin
    if (armed) begin
      cover (e2_valid[0] && (e2_tid[0+:TID_W] == 1'b1) && fwd_cand[1] && fwd_covers[1]);
      cover (e2_valid[1] && (e2_tid[TID_W+:TID_W] == 1'b0) && fwd_cand[2] && fwd_covers[2] &&
             fwd_cand[1]);
    end
  end

`else

  // Forward the last copied value of every byte, and nothing from a set the thread never wrote
  a_csb_fwd_bytes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) data_ok == 2'b11)
  else $error("csb: forwarded byte differs from the thread's last copy");
  a_csb_fwd_thread :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) none_ok == 2'b11)
  else $error("csb: candidate for a set the thread has never copied to");
  a_csb_fwd_other :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) other_ok == 2'b11)
  else $error("csb: a thread other than the load's reports a forward");

`endif

endmodule

bind tky_csb tky_csb_formal_sva #(
    .THREADS(THREADS)
) u_tky_csb_formal_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .sq2csb_valid       (sq2csb_valid),
    .sq2csb_line        (sq2csb_line),
    .sq2csb_word        (sq2csb_word),
    .sq2csb_mask        (sq2csb_mask),
    .sq2csb_data        (sq2csb_data),
    .csb2sq_ready       (csb2sq_ready),
    .fwd_e1_valid       (fwd_e1_valid),
    .fwd_e1_tid         (fwd_e1_tid),
    .fwd_e1_va          (fwd_e1_va),
    .fwd_e1_mask        (fwd_e1_mask),
    .fwd_cand           (fwd_cand),
    .fwd_ppn            (fwd_ppn),
    .fwd_covers         (fwd_covers),
    .fwd_data           (fwd_data),
    .fwd_csb_idx        (fwd_csb_idx),
    .drain_valid        (drain_valid),
    .drain_csb_idx      (drain_csb_idx),
    .drain_take         (drain_take),
    .drain_done_valid   (drain_done_valid),
    .drain_done_tid     (drain_done_tid),
    .drain_done_csb_idx (drain_done_csb_idx),
    .drain_retry_valid  (drain_retry_valid),
    .drain_retry_tid    (drain_retry_tid),
    .drain_retry_csb_idx(drain_retry_csb_idx),
    .drain_error_valid  (drain_error_valid),
    .drain_error_tid    (drain_error_tid),
    .drain_error_csb_idx(drain_error_csb_idx)
);
