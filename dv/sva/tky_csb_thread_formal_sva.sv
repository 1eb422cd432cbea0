// CSB thread forwarding checker

`include "tky_lsu_defs.vh"

module tky_csb_thread_formal_sva #(
    parameter E = 6,
    parameter THREAD = 0
) (
    input wire clk,
    input wire rst_n,

    // Copy from the SQ
    input wire                         copy_valid,
    input wire [ `TKY_LINE_ADDR_W-1:0] copy_line,
    input wire [                  2:0] copy_word,
    input wire [2*`TKY_WORD_BYTES-1:0] copy_mask,
    input wire [      2*`TKY_XLEN-1:0] copy_data,
    input wire                         copy_ready,

    // Forward search
    input wire [                      1:0] fwd_e1_valid,
    input wire [         2*`TKY_TID_W-1:0] fwd_e1_tid,
    input wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    input wire [    2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,
    input wire [                      1:0] fwd_cand,
    input wire [         2*`TKY_PPN_W-1:0] fwd_ppn,
    input wire [                      1:0] fwd_covers,
    input wire [          2*`TKY_XLEN-1:0] fwd_data,
    input wire [     2*`TKY_CSB_IDX_W-1:0] fwd_csb_idx,

    // Drains and their results
    input wire                      drain_take,
    input wire                      done_valid,
    input wire [`TKY_CSB_IDX_W-1:0] done_csb_idx,
    input wire                      retry_valid,
    input wire [`TKY_CSB_IDX_W-1:0] retry_csb_idx,
    input wire                      error_valid,
    input wire [`TKY_CSB_IDX_W-1:0] error_csb_idx,

    // Entry state
    input wire [                 E-1:0] valid_reg,
    input wire [               E*2-1:0] state_reg,
    input wire [                 E-1:0] wait_reg,
    input wire [               E*E-1:0] age_reg,
    input wire [    `TKY_CSB_IDX_W-1:0] young_idx_reg,
    input wire [E*`TKY_LINE_ADDR_W-1:0] line_reg,
    input wire [ E*`TKY_LINE_BYTES-1:0] mask_reg,
    input wire [  E*`TKY_LINE_BITS-1:0] data_reg
);

  localparam LINE_W = `TKY_LINE_ADDR_W;
  localparam PPN_W = `TKY_PPN_W;
  localparam WB = `TKY_WORD_BYTES;
  localparam XLEN = `TKY_XLEN;
  localparam VA_W = `TKY_PAGE_OFF_W - 3;
  localparam SET_W = `TKY_PAGE_OFF_W - 6;
  localparam IDX_W = `TKY_CSB_IDX_W;
  localparam LB = `TKY_LINE_BYTES;
  localparam LBITS = `TKY_LINE_BITS;
  localparam [1:0] ST_QUEUED = 2'd0;
  localparam [1:0] ST_SENT = 2'd1;
  localparam [1:0] ST_WRITTEN = 2'd2;

  reg reset_seen;
  reg armed;

  initial reset_seen = 1'b0;
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    armed <= reset_seen && rst_n;
  end

  wire copy_fire = copy_valid && copy_ready;

  // Watched word: line and word within the line
  wire [LINE_W-1:0] watch_line;
  wire [       2:0] watch_word;

`ifdef FORMAL
  // Start the watched word at any value and hold it
  reg [LINE_W-1:0] watch_line_reg;
  reg [       2:0] watch_word_reg;

  always @(posedge clk) begin
    watch_line_reg <= watch_line_reg;
    watch_word_reg <= watch_word_reg;
  end

  assign watch_line = watch_line_reg;
  assign watch_word = watch_word_reg;
`else
  reg [LINE_W-1:0] watch_line_reg;
  reg [       2:0] watch_word_reg;
  reg              watch_set;

  // Watch the first word copied after reset, from its own copy on
  always @(posedge clk) begin
    if (!rst_n) begin
      watch_set <= 1'b0;
    end else if (!watch_set && copy_fire) begin
      watch_set      <= 1'b1;
      watch_line_reg <= copy_line;
      watch_word_reg <= copy_word;
    end
  end

  assign watch_line = watch_set ? watch_line_reg : copy_line;
  assign watch_word = watch_set ? watch_word_reg : copy_word;
`endif

  // Find the bytes of the watched word that this copy writes
  reg [  WB-1:0] copy_bytes;
  reg [WB*8-1:0] copy_values;
  reg            copy_set;

  always @* begin : watch_copy
    copy_bytes  = {WB{1'b0}};
    copy_values = copy_data[0+:WB*8];
    copy_set    = copy_fire && (copy_line[0+:SET_W] == watch_line[0+:SET_W]);
    if (copy_fire && (copy_line == watch_line) && (copy_word == watch_word)) begin
      copy_bytes  = copy_mask[0+:WB];
      copy_values = copy_data[0+:WB*8];
    end else if (copy_fire && (copy_line == watch_line) && (copy_word + 3'd1 == watch_word) &&
                 (copy_word != 3'd7)) begin
      copy_bytes  = copy_mask[WB+:WB];
      copy_values = copy_data[WB*8+:WB*8];
    end
  end

  // Keep the last value each byte of the watched word was copied with
  reg [  WB-1:0] written;
  reg [WB*8-1:0] latest;
  reg            set_touched;

  always @(posedge clk) begin : follow_copies
    integer b;

    if (!rst_n) begin
      written     <= {WB{1'b0}};
      set_touched <= 1'b0;
    end else begin
      if (copy_set) set_touched <= 1'b1;
      for (b = 0; b < WB; b = b + 1) begin
        if (copy_bytes[b]) begin
          written[b] <= 1'b1;
          latest[b*8+:8] <= copy_values[b*8+:8];
        end
      end
    end
  end

  // Take a snapshot of the watched word for each search in E1
  reg [     1:0] e2_search;
  reg [     1:0] e2_watch;
  reg [     1:0] e2_fresh;
  reg [  WB-1:0] e2_mask   [0:1];
  reg [  WB-1:0] e2_written[0:1];
  reg [WB*8-1:0] e2_latest [0:1];

  always @(posedge clk) begin : snapshot
    integer p;

    for (p = 0; p < 2; p = p + 1) begin
      e2_search[p] <= rst_n && fwd_e1_valid[p] && (fwd_e1_tid[p*`TKY_TID_W+:`TKY_TID_W] == THREAD);
      e2_watch[p] <= rst_n && fwd_e1_valid[p] && (fwd_e1_tid[p*`TKY_TID_W+:`TKY_TID_W] == THREAD) &&
          (fwd_e1_va[p*VA_W+:VA_W] == {watch_line[0+:SET_W], watch_word});
      e2_fresh[p] <= !set_touched && !copy_set;
      e2_mask[p] <= fwd_e1_mask[p*WB+:WB];
      e2_written[p] <= written;
      e2_latest[p] <= latest;
    end
  end

  // Check the forwarded bytes, the candidate of an untouched set and the idle outputs
  reg [1:0] data_ok;
  reg [1:0] none_ok;
  reg [1:0] idle_ok;

  always @* begin : check_forward
    integer p;
    integer b;
    reg [7:0] value;

    value = 8'd0;
    for (p = 0; p < 2; p = p + 1) begin
      data_ok[p] = 1'b1;
      none_ok[p] = 1'b1;
      idle_ok[p] = 1'b1;
      if (e2_watch[p] && fwd_cand[p] && fwd_covers[p] &&
          (fwd_ppn[p*PPN_W+:PPN_W] == watch_line[SET_W+:PPN_W])) begin
        for (b = 0; b < WB; b = b + 1) begin
          value = fwd_data[p*XLEN+b*8+:8];
          if (e2_mask[p][b] && !((e2_written[p][b] && (value == e2_latest[p][b*8+:8])) ||
                                 (written[b] && (value == latest[b*8+:8]))))
            data_ok[p] = 1'b0;
        end
      end
      if (e2_watch[p] && e2_fresh[p] && fwd_cand[p]) none_ok[p] = 1'b0;
      if (!e2_search[p] && (fwd_cand[p] || (fwd_ppn[p*PPN_W+:PPN_W] != {PPN_W{1'b0}}) ||
                            (fwd_data[p*XLEN+:XLEN] != {XLEN{1'b0}}) ||
                            (fwd_csb_idx[p*IDX_W+:IDX_W] != {IDX_W{1'b0}})))
        idle_ok[p] = 1'b0;
    end
  end

  // Entry invariants: a strict age order, the youngest pointer, writes in age order, and the
  // watched bytes of every entry on the watched line that no younger entry overwrote
  reg order_ok;
  reg young_ok;
  reg written_ok;
  reg bytes_ok;
  reg touched_ok;

  function automatic [1:0] state_of;
    input [E*2-1:0] state;
    input integer index;
    state_of = state[index*2+:2];
  endfunction

  // Take the watched word of every entry once
  reg [     E-1:0] on_line;
  reg [  WB*E-1:0] entry_bytes;
  reg [WB*8*E-1:0] entry_word;

  always @* begin : watched_entries
    integer i;
    reg [LB-1:0] mask;
    reg [LBITS-1:0] data;

    for (i = 0; i < E; i = i + 1) begin
      mask = mask_reg[i*LB+:LB] >> {watch_word, 3'b000};
      data = data_reg[i*LBITS+:LBITS] >> {watch_word, 6'b000000};
      on_line[i] = valid_reg[i] && (line_reg[i*LINE_W+:LINE_W] == watch_line);
      entry_bytes[i*WB+:WB] = on_line[i] ? mask[0+:WB] : {WB{1'b0}};
      entry_word[i*WB*8+:WB*8] = data[0+:WB*8];
    end
  end

  always @* begin : invariants
    integer i;
    integer j;
    integer k;
    integer b;
    reg covered;

    covered    = 1'b0;
    order_ok   = 1'b1;
    young_ok   = 1'b1;
    written_ok = 1'b1;
    bytes_ok   = 1'b1;
    touched_ok = 1'b1;
    if (young_idx_reg >= E) young_ok = 1'b0;
    for (i = 0; i < E; i = i + 1) begin
      if (valid_reg[i] && age_reg[i*E+i]) order_ok = 1'b0;
      for (j = 0; j < E; j = j + 1) begin
        if ((i != j) && valid_reg[i] && valid_reg[j] && (age_reg[i*E+j] == age_reg[j*E+i]))
          order_ok = 1'b0;
        for (k = 0; k < E; k = k + 1) begin
          if (valid_reg[i] && valid_reg[j] && valid_reg[k] && age_reg[i*E+j] && age_reg[j*E+k] &&
              !age_reg[i*E+k])
            order_ok = 1'b0;
        end
        if ((young_idx_reg == i[IDX_W-1:0]) && valid_reg[i] && valid_reg[j] && (i != j) &&
            !age_reg[i*E+j])
          young_ok = 1'b0;
        if (valid_reg[i] && valid_reg[j] && (state_of(state_reg, i) == ST_WRITTEN) &&
            age_reg[i*E+j] && (state_of(state_reg, j) != ST_WRITTEN))
          written_ok = 1'b0;
      end
      if (valid_reg[i] && (line_reg[i*LINE_W+:SET_W] == watch_line[0+:SET_W]) && !set_touched)
        touched_ok = 1'b0;
      for (b = 0; b < WB; b = b + 1) begin
        if (entry_bytes[i*WB+b]) begin
          covered = 1'b0;
          for (j = 0; j < E; j = j + 1) begin
            if (entry_bytes[j*WB+b] && age_reg[j*E+i]) covered = 1'b1;
          end
          if (!written[b] || (!covered && (entry_word[i*WB*8+b*8+:8] != latest[b*8+:8])))
            bytes_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL

  reg [1:0] start_count = 2'd0;
  always @(posedge clk) if (start_count != 2'd3) start_count <= start_count + 2'd1;
  always @(*) assume (rst_n == (start_count != 2'd0));
  always @(*) assert ((start_count == 2'd0) || reset_seen);
  always @(*) assert ((start_count < 2'd2) || armed);

  // Write and drop entries in age order, retry only sent ones, one result per entry
  function automatic older_written;
    input [IDX_W-1:0] index;
    integer k;
    begin
      older_written = 1'b1;
      for (k = 0; k < E; k = k + 1) begin
        if (valid_reg[k] && age_reg[index*E+k] && (state_of(state_reg, k) != ST_WRITTEN))
          older_written = 1'b0;
      end
    end
  endfunction

  reg env_ok;

  always @* begin : environment
    env_ok = 1'b1;
    if (done_valid && !(valid_reg[done_csb_idx] && (state_of(state_reg, done_csb_idx) == ST_SENT) &&
                        older_written(done_csb_idx)))
      env_ok = 1'b0;
    if (error_valid && !(valid_reg[error_csb_idx] && older_written(error_csb_idx) &&
                         ((state_of(state_reg, error_csb_idx) == ST_SENT) ||
                          ((state_of(state_reg, error_csb_idx) == ST_QUEUED) && wait_reg[error_csb_idx]))))
      env_ok = 1'b0;
    if (retry_valid && !(valid_reg[retry_csb_idx] && (state_of(state_reg, retry_csb_idx) == ST_SENT)))
      env_ok = 1'b0;
    if (retry_valid && drain_take) env_ok = 1'b0;
    if (done_valid && error_valid && (done_csb_idx == error_csb_idx)) env_ok = 1'b0;
    if (done_valid && retry_valid && (done_csb_idx == retry_csb_idx)) env_ok = 1'b0;
    if (error_valid && retry_valid && (error_csb_idx == retry_csb_idx)) env_ok = 1'b0;
    if (copy_valid && (copy_word == 3'd7) && (copy_mask[WB+:WB] != {WB{1'b0}})) env_ok = 1'b0;
  end

  always @(*) if (rst_n) assume (env_ok);

  // Check from the first cycle after reset, so that an induction step cannot start with the checks off
  always @(*) begin
    if (rst_n) begin
      assert (data_ok[0]);
      assert (data_ok[1]);
      assert (none_ok[0]);
      assert (none_ok[1]);
      assert (idle_ok[0]);
      assert (idle_ok[1]);
      assert (order_ok);
      assert (young_ok);
      assert (written_ok);
      assert (bytes_ok);
      assert (touched_ok);
    end
  end

  always @(*) begin
    if (armed) begin
      cover (e2_watch[0] && fwd_cand[0] && fwd_covers[0] && (e2_mask[0] == 8'hFF) &&
             (e2_written[0] == 8'hFF));
      cover (e2_watch[1] && fwd_cand[1] && fwd_covers[1] &&
             ((valid_reg & (valid_reg - 1'b1)) != {E{1'b0}}));
      cover (e2_watch[0] && fwd_cand[0] && !fwd_covers[0]);
      cover (e2_watch[1] && fwd_cand[1] && fwd_covers[1] && done_valid);
    end
  end

`else

  // Forward the last copied value of every byte, nothing from an untouched set, nothing without a search
  a_csb_thread_fwd_bytes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) data_ok == 2'b11)
  else $error("csb thread: forwarded byte differs from its last copy");
  a_csb_thread_fwd_none :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) none_ok == 2'b11)
  else $error("csb thread: candidate for a set the thread has never copied to");
  a_csb_thread_fwd_idle :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) idle_ok == 2'b11)
  else $error("csb thread: forward outputs without a search in E1");
  a_csb_thread_order :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) order_ok && young_ok && written_ok)
  else $error("csb thread: age order, youngest pointer or write order broken");
  a_csb_thread_bytes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) bytes_ok && touched_ok)
  else $error("csb thread: an entry holds a watched byte other than its last copy");

`endif

endmodule

bind tky_csb_thread tky_csb_thread_formal_sva #(
    .E     (`TKY_CSB_PER_THREAD),
    .THREAD(THREAD)
) u_tky_csb_thread_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .copy_valid   (copy_valid),
    .copy_line    (copy_line),
    .copy_word    (copy_word),
    .copy_mask    (copy_mask),
    .copy_data    (copy_data),
    .copy_ready   (copy_ready),
    .fwd_e1_valid (fwd_e1_valid),
    .fwd_e1_tid   (fwd_e1_tid),
    .fwd_e1_va    (fwd_e1_va),
    .fwd_e1_mask  (fwd_e1_mask),
    .fwd_cand     (fwd_cand),
    .fwd_ppn      (fwd_ppn),
    .fwd_covers   (fwd_covers),
    .fwd_data     (fwd_data),
    .fwd_csb_idx  (fwd_csb_idx),
    .drain_take   (drain_take),
    .done_valid   (done_valid),
    .done_csb_idx (done_csb_idx),
    .retry_valid  (retry_valid),
    .retry_csb_idx(retry_csb_idx),
    .error_valid  (error_valid),
    .error_csb_idx(error_csb_idx),
    .valid_reg    (valid_reg),
    .state_reg    (state_reg),
    .wait_reg     (wait_reg),
    .age_reg      (age_reg),
    .young_idx_reg(young_idx_reg),
    .line_reg     (line_reg),
    .mask_reg     (mask_reg),
    .data_reg     (data_reg)
);
