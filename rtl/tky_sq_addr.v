// Store queue address fields

`include "tky_lsu_defs.vh"

module tky_sq_addr #(
    parameter SQ_DEPTH = 48
) (
    input wire clk,

    // Dispatch
    input wire                     s_disp_st_valid,
    input wire [`TKY_SQ_IDX_W-1:0] disp_sq_idx,
    input wire [     SQ_DEPTH-1:0] ent_valid,

    // Address write (S2)
    input wire                       aw_valid,
    input wire [  `TKY_SQ_IDX_W-1:0] aw_sq_idx,
    input wire [      `TKY_VA_W-1:0] aw_va,
    input wire [     `TKY_PPN_W-1:0] aw_ppn0,
    input wire [     `TKY_PPN_W-1:0] aw_ppn1,
    input wire [`TKY_WORD_BYTES-1:0] aw_mask0,
    input wire [`TKY_WORD_BYTES-1:0] aw_mask1,
    input wire                       aw_two_words,

    // Address replay, read one cycle ahead of its offer
    input  wire [ SQ_DEPTH-1:0] rpl_pick_hot,
    output reg  [`TKY_VA_W-1:0] rpl_va,

    // Atomic hand-over, read a cycle after its pick
    input  wire [ `TKY_MAX_THREADS*SQ_DEPTH-1:0] atomic_hot,
    output reg  [`TKY_MAX_THREADS*`TKY_PA_W-1:0] m_amo_pa,

    // Completion value: the VA of a fault, or the atomic result
    input  wire [ SQ_DEPTH-1:0] stc_pick_hot,
    input  wire                 stc_pick_va,
    input  wire                 stc_pick_answer,
    input  wire [`TKY_XLEN-1:0] stc_answer,
    output reg  [`TKY_XLEN-1:0] m_stc_data,

    // Entry fields
    output wire [          SQ_DEPTH*`TKY_VA_W-1:0] ent_va,
    output wire [         SQ_DEPTH*`TKY_PPN_W-1:0] ent_ppn0,
    output wire [         SQ_DEPTH*`TKY_PPN_W-1:0] ent_ppn1,
    output wire [SQ_DEPTH*(`TKY_PAGE_OFF_W-3)-1:0] ent_word1,
    output wire [    SQ_DEPTH*`TKY_WORD_BYTES-1:0] ent_mask0,
    output wire [    SQ_DEPTH*`TKY_WORD_BYTES-1:0] ent_mask1,
    output wire [                    SQ_DEPTH-1:0] ent_two
);

  localparam N = SQ_DEPTH;
  localparam WORD_OFF_W = `TKY_PAGE_OFF_W - 3;

  reg [                N-1:0] disp_hot;
  reg [                N-1:0] aw_hot;

  reg [      N*`TKY_VA_W-1:0] va_reg;
  reg [     N*`TKY_PPN_W-1:0] ppn0_reg;
  reg [     N*`TKY_PPN_W-1:0] ppn1_reg;
  reg [     N*WORD_OFF_W-1:0] word1_reg;
  reg [N*`TKY_WORD_BYTES-1:0] mask0_reg;
  reg [N*`TKY_WORD_BYTES-1:0] mask1_reg;
  reg [                N-1:0] two_reg;

  // Decode the dispatch and the address write
  always @(*) begin : event_decode
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      disp_hot[i] = s_disp_st_valid && (disp_sq_idx == i[`TKY_SQ_IDX_W-1:0]);
      aw_hot[i]   = aw_valid && (aw_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && ent_valid[i];
    end
  end

  // Write the address, and clear the masks of a new entry. The fields have no reset, because
  // every reader qualifies them with the entry state.
  always @(posedge clk) begin : update_entries
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (aw_hot[i]) begin
        va_reg[i*`TKY_VA_W+:`TKY_VA_W] <= aw_va;
        ppn0_reg[i*`TKY_PPN_W+:`TKY_PPN_W] <= aw_ppn0;
        ppn1_reg[i*`TKY_PPN_W+:`TKY_PPN_W] <= aw_ppn1;
        word1_reg[i*WORD_OFF_W+:WORD_OFF_W] <= aw_va[`TKY_PAGE_OFF_W-1:3] + 1'b1;
        mask0_reg[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] <= aw_mask0;
        mask1_reg[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] <= aw_mask1;
        two_reg[i] <= aw_two_words;
      end
      if (disp_hot[i]) begin
        mask0_reg[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] <= {`TKY_WORD_BYTES{1'b0}};
        mask1_reg[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] <= {`TKY_WORD_BYTES{1'b0}};
        two_reg[i] <= 1'b0;
      end
    end
  end

  // Select one entry's VA by a one-hot vector
  function automatic [`TKY_VA_W-1:0] pick_va;
    input [N-1:0] hot;
    integer n;
    begin
      pick_va = {`TKY_VA_W{1'b0}};
      for (n = 0; n < N; n = n + 1) if (hot[n]) pick_va = pick_va | va_reg[n*`TKY_VA_W+:`TKY_VA_W];
    end
  endfunction

  // Read the VA of the next replay offer
  always @(posedge clk) begin : replay_read
    rpl_va <= pick_va(rpl_pick_hot);
  end

  // Read the address of each thread's atomic
  always @(posedge clk) begin : atomic_read
    integer i;
    integer t;
    reg [`TKY_PA_W-1:0] picked;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      picked = {`TKY_PA_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (atomic_hot[t*N+i]) begin
          picked = picked | {
            ppn0_reg[i*`TKY_PPN_W+:`TKY_PPN_W], va_reg[i*`TKY_VA_W+:`TKY_PAGE_OFF_W]
          };
        end
      end
      m_amo_pa[t*`TKY_PA_W+:`TKY_PA_W] <= picked;
    end
  end

  // Register the completion value
  always @(posedge clk) begin : completion_read
    if (stc_pick_va) m_stc_data <= pick_va(stc_pick_hot);
    else if (stc_pick_answer) m_stc_data <= stc_answer;
    else m_stc_data <= {`TKY_XLEN{1'b0}};
  end

  assign ent_va    = va_reg;
  assign ent_ppn0  = ppn0_reg;
  assign ent_ppn1  = ppn1_reg;
  assign ent_word1 = word1_reg;
  assign ent_mask0 = mask0_reg;
  assign ent_mask1 = mask1_reg;
  assign ent_two   = two_reg;

endmodule
