// Predicted addresses and their issue compare

`include "tky_lsu_defs.vh"

module tky_lq_pred_addr #(
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Predictions
    input wire [                1:0] lap_ld_valid,
    input wire [                1:0] lap_ld_launch,
    input wire [2*`TKY_LQ_IDX_W-1:0] lap_ld_lq_idx,
    input wire [    2*`TKY_VA_W-1:0] lap_ld_va,

    // Entry release from the LQ
    input wire [LQ_DEPTH-1:0] lq_freed,

    // Launch offers, followed from the armed entries like the launch unit does
    input  wire [   LQ_DEPTH-1:0] armed,
    input  wire [   LQ_DEPTH-1:0] blocked_vec,
    output reg  [2*`TKY_VA_W-1:0] lch_va,
    input  wire [            1:0] lch_take,

    // Issue record
    input wire [                1:0] rec_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    input wire [    2*`TKY_VA_W-1:0] rec_va,

    // Compare results
    output reg  [                1:0] cmp_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] cmp_idx,
    output reg  [                1:0] cmp_match,
    output reg  [                1:0] mis_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] mis_lq_idx,
    output reg  [                1:0] evt_mis_valid,
    output reg  [   2*`TKY_TID_W-1:0] evt_mis_tid,

    // Issued entries
    output reg [LQ_DEPTH-1:0] issued
);

  localparam IDX_W = `TKY_LQ_IDX_W;

  // Entry fields
  reg [ LQ_DEPTH-1:0] has_pred_reg;
  reg [ LQ_DEPTH-1:0] has_pred_next;
  reg [ LQ_DEPTH-1:0] issued_next;
  reg [ LQ_DEPTH-1:0] tid_reg;

  // Compare stage and launch offer copies
  reg [    IDX_W-1:0] cmp_idx_reg   [0:1];
  reg [`TKY_VA_W-1:0] cmp_va_reg    [0:1];

  assign cmp_idx = {cmp_idx_reg[1], cmp_idx_reg[0]};
  assign mis_lq_idx = cmp_idx;

  // Follow the offers with a copy of the launch unit's offer registers and read their next indices
  wire [ 2*IDX_W-1:0] offer_idx;
  wire [ 2*IDX_W-1:0] offer_idx_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         1:0] offer_valid;
  wire [LQ_DEPTH-1:0] issuing;
  /* verilator lint_on UNUSEDSIGNAL */

  tky_lq_pred_offer #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_offer (
      .clk           (clk),
      .rst_n         (rst_n),
      .armed         (armed),
      .entry_tid     (tid_reg),
      .blocked_vec   (blocked_vec),
      .rec_valid     (rec_valid),
      .rec_lq_idx    (rec_lq_idx),
      .lch_valid     (offer_valid),
      .offer_idx     (offer_idx),
      .next_offer_idx(offer_idx_next),
      .lch_take      (lch_take),
      .issuing       (issuing)
  );

  // Predicted address array
  // The array has two write ports and four read ports. Each write port owns a bank of four 1R1W
  // copies, one per read port, and a live-value bit per entry names the bank written last. Every
  // read knows its index a cycle ahead, so the copies are read then, and a write of that cycle to
  // the same entry is forwarded from its register. The live-value bits are part of the array and
  // keep their value through reset like its rows.
  localparam READS = 4;
  localparam OFFERS = 2;
  localparam ROW_W = $clog2(LQ_DEPTH);

  wire [            1:0] write_en;
  reg  [   LQ_DEPTH-1:0] live_bank_reg;
  reg  [            1:0] write_valid_reg;
  reg  [      IDX_W-1:0] write_idx_reg   [      0:1];
  reg  [  `TKY_VA_W-1:0] write_va_reg    [      0:1];
  reg  [            1:0] forward_next    [      0:1];
  reg  [            1:0] forward_reg     [      0:1];
  reg  [            1:0] bank_next;
  reg  [            1:0] bank_reg;
  wire [READS*IDX_W-1:0] read_idx_next;
  wire [  `TKY_VA_W-1:0] bank_va         [      0:1] [0:READS-1];
  reg  [  `TKY_VA_W-1:0] read_va         [0:READS-1];

  assign write_en = lap_ld_valid & lap_ld_launch;

  // Read the offers and the compares at the indices they take next. Reset clears both index
  // registers, so the reads follow them to entry 0.
  assign read_idx_next = rst_n ? {rec_lq_idx, offer_idx_next} : {READS * IDX_W{1'b0}};

  genvar bank, port;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      for (port = 0; port < READS; port = port + 1) begin : g_port
        tky_ram_1r1w #(
            .DEPTH(LQ_DEPTH),
            .WIDTH(`TKY_VA_W),
            .MACRO(1)
        ) u_va (
            .clk    (clk),
            .rst_n  (rst_n),
            .rd_en  (1'b1),
            .rd_addr(read_idx_next[port*IDX_W+:ROW_W]),
            .rd_data(bank_va[bank][port]),
            .wr_en  (write_en[bank]),
            .wr_addr(lap_ld_lq_idx[bank*IDX_W+:ROW_W]),
            .wr_mask({`TKY_VA_W{1'b1}}),
            .wr_data(lap_ld_va[bank*`TKY_VA_W+:`TKY_VA_W])
        );
      end
    end
  endgenerate

  // Choose the compare reads' sources a cycle ahead, because their data feeds the mismatch outputs
  // through the address compare
  always @* begin : choose_compare_sources
    integer c;
    integer k;
    reg [IDX_W-1:0] entry;

    for (c = 0; c < 2; c = c + 1) begin
      entry = read_idx_next[(OFFERS+c)*IDX_W+:IDX_W];
      bank_next[c] = live_bank_reg[entry];
      for (k = 0; k < 2; k = k + 1) begin
        forward_next[k][c] = write_en[k] && lap_ld_lq_idx[k*IDX_W+:IDX_W] == entry;
      end
    end
  end

  // Take a forwarded write, the second port first, or else the live bank. Offers choose from their
  // registered index beside the read, because their next index arrives late in the cycle.
  always @* begin : select_reads
    integer r;
    reg [IDX_W-1:0] entry;

    for (r = 0; r < OFFERS; r = r + 1) begin
      entry = offer_idx[r*IDX_W+:IDX_W];
      if (write_valid_reg[1] && write_idx_reg[1] == entry) read_va[r] = write_va_reg[1];
      else if (write_valid_reg[0] && write_idx_reg[0] == entry) read_va[r] = write_va_reg[0];
      else read_va[r] = bank_va[live_bank_reg[entry]][r];
    end
    for (r = OFFERS; r < READS; r = r + 1) begin
      if (forward_reg[1][r-OFFERS]) read_va[r] = write_va_reg[1];
      else if (forward_reg[0][r-OFFERS]) read_va[r] = write_va_reg[0];
      else read_va[r] = bank_va[bank_reg[r-OFFERS]][r];
    end
  end

  // Drive the offered addresses
  always @* begin : drive_offers
    integer k;

    for (k = 0; k < 2; k = k + 1) lch_va[k*`TKY_VA_W+:`TKY_VA_W] = read_va[k];
  end

  // Compare issued addresses with the predictions
  always @* begin : compare
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      cmp_match[k] = read_va[2+k] == cmp_va_reg[k];
      mis_valid[k] = cmp_valid[k] && has_pred_reg[cmp_idx_reg[k]] && !cmp_match[k];
      evt_mis_valid[k] = mis_valid[k];
      evt_mis_tid[k] = tid_reg[cmp_idx_reg[k]];
    end
  end

  // Mark predicted and issued entries
  reg [IDX_W-1:0] idx;

  always @* begin : next_state
    integer k;

    has_pred_next = has_pred_reg;
    issued_next   = issued;

    // Take predictions that arrive before their issue
    for (k = 0; k < 2; k = k + 1) begin
      idx = lap_ld_lq_idx[k*IDX_W+:IDX_W];
      if (lap_ld_valid[k] && lap_ld_launch[k] && !lq_freed[idx] && !issued[idx] &&
          !(rec_valid[0] && rec_lq_idx[0+:IDX_W] == idx) &&
          !(rec_valid[1] && rec_lq_idx[IDX_W+:IDX_W] == idx))
        has_pred_next[idx] = 1'b1;
    end

    // Clear released entries and set up dispatched ones
    has_pred_next = has_pred_next & ~lq_freed;
    issued_next   = issued_next & ~lq_freed;
    for (k = 0; k < 2; k = k + 1) begin
      idx = disp_ld_lq_idx[k*IDX_W+:IDX_W];
      if (s_disp_ld_valid[k]) begin
        has_pred_next[idx] = 1'b0;
        issued_next[idx]   = 1'b0;
      end
    end

    // Mark issued entries last to keep an issue in the dispatch cycle
    for (k = 0; k < 2; k = k + 1) begin
      if (rec_valid[k]) issued_next[rec_lq_idx[k*IDX_W+:IDX_W]] = 1'b1;
    end
  end

  // Update control state
  always @(posedge clk) begin : update_control
    integer k;

    if (!rst_n) begin
      has_pred_reg <= {LQ_DEPTH{1'b0}};
      issued <= {LQ_DEPTH{1'b0}};
      cmp_valid <= 2'b00;
      write_valid_reg <= 2'b00;
      bank_reg <= 2'b00;
      for (k = 0; k < 2; k = k + 1) begin
        cmp_idx_reg[k]   <= {IDX_W{1'b0}};
        write_idx_reg[k] <= {IDX_W{1'b0}};
        forward_reg[k]   <= 2'b00;
      end
    end else begin
      has_pred_reg <= has_pred_next;
      issued <= issued_next;
      cmp_valid <= rec_valid;
      write_valid_reg <= write_en;
      bank_reg <= bank_next;
      for (k = 0; k < 2; k = k + 1) begin
        cmp_idx_reg[k]   <= rec_lq_idx[k*IDX_W+:IDX_W];
        write_idx_reg[k] <= lap_ld_lq_idx[k*IDX_W+:IDX_W];
        forward_reg[k]   <= forward_next[k];
      end
    end
  end

  // Keep addresses and threads without reset because the launch state guards them
  always @(posedge clk) begin : update_fields
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      cmp_va_reg[k] <= rec_va[k*`TKY_VA_W+:`TKY_VA_W];
      if (s_disp_ld_valid[k])
        tid_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= s_disp_ld_tid[k*`TKY_TID_W+:`TKY_TID_W];
      write_va_reg[k] <= lap_ld_va[k*`TKY_VA_W+:`TKY_VA_W];
      if (write_en[k] && rst_n) live_bank_reg[lap_ld_lq_idx[k*IDX_W+:IDX_W]] <= k[0];
    end
  end

endmodule
