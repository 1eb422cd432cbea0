// Load pipe unit testbench top

`include "tky_lsu_defs.vh"

module tky_ld_unit #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Issue ports and the E1 issue check
    input  wire [                1:0] s_ldis_valid,
    output wire [                1:0] s_ldis_ready,
    input  wire [2*`TKY_LQ_IDX_W-1:0] s_ldis_lq_idx,
    input  wire [    2*`TKY_XLEN-1:0] s_ldis_base,
    input  wire [2*`TKY_OFFSET_W-1:0] s_ldis_offset,
    input  wire [   2*`TKY_TID_W-1:0] s_ldis_tid,
    input  wire [   2*`TKY_ROB_W-1:0] s_ldis_rob,
    input  wire [  2*`TKY_SIZE_W-1:0] s_ldis_size,
    input  wire [                1:0] s_ldis_signed,
    input  wire [                1:0] issue_blocked,

    // Issue record
    output wire [                1:0] rec_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    output wire [    2*`TKY_VA_W-1:0] rec_va,
    output wire [                1:0] rec_park,
    output wire [  2*`TKY_PARK_W-1:0] rec_cause,

    // Replay offers
    input  wire [                1:0] rpl_valid,
    input  wire [2*`TKY_LQ_IDX_W-1:0] rpl_lq_idx,
    input  wire [   2*`TKY_TID_W-1:0] rpl_tid,
    input  wire [   2*`TKY_ROB_W-1:0] rpl_rob,
    input  wire [    2*`TKY_VA_W-1:0] rpl_va,
    input  wire [  2*`TKY_SIZE_W-1:0] rpl_size,
    input  wire [                1:0] rpl_signed,
    input  wire [ 2*`TKY_FAULT_W-1:0] rpl_prefault,
    input  wire [    2*`TKY_VA_W-1:0] rpl_prefault_va,
    output wire [                1:0] rpl_take,

    // Control pipe and flush
    input wire [                  `TKY_BANKS-1:0] ctrl_bank_busy_next,
    input wire                                    ctrl_set_wr_next_valid,
    input wire [                  `TKY_SET_W-1:0] ctrl_set_wr_next_set,
    input wire [                  `TKY_BANKS-1:0] ctrl_set_wr_next_banks,
    input wire [            `TKY_MAX_THREADS-1:0] flush_valid,
    input wire [ `TKY_MAX_THREADS*`TKY_ROB_W-1:0] flush_rob,
    input wire [`TKY_MAX_THREADS*`TKY_ASID_W-1:0] ctx_asid,

    // Array reads
    output wire [                        1:0] rd_en,
    output wire [           2*`TKY_SET_W-1:0] rd_set,
    output wire [          2*`TKY_BANK_W-1:0] rd_bank,
    input  wire [    2*`TKY_ROW_TAG_BITS-1:0] tag_rd_tags,
    input  wire [  2*`TKY_WAYS*`TKY_XLEN-1:0] data_rd_row,
    output wire [           2*`TKY_SET_W-1:0] mesi_rd_set,
    input  wire [2*`TKY_WAYS*`TKY_MESI_W-1:0] mesi_rd_state,

    // DTLB
    output wire [               1:0] dtlb_valid,
    output wire [  2*`TKY_TID_W-1:0] dtlb_tid,
    output wire [   2*`TKY_VA_W-1:0] dtlb_va,
    input  wire [               1:0] dtlb_hit,
    input  wire [  2*`TKY_PPN_W-1:0] dtlb_ppn,
    input  wire [               1:0] dtlb_miss,
    input  wire [2*`TKY_FAULT_W-1:0] dtlb_fault,

    // SQ and CSB
    output wire [                                  1:0] fwd_e1_valid,
    output wire [                     2*`TKY_TID_W-1:0] fwd_e1_tid,
    output wire [                     2*`TKY_ROB_W-1:0] fwd_e1_rob,
    output wire [            2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    output wire [                2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,
    input  wire [                                  1:0] sq_fwd_cand,
    input  wire [                     2*`TKY_PPN_W-1:0] sq_fwd_ppn,
    input  wire [                                  1:0] sq_fwd_covers,
    input  wire [                                  1:0] sq_fwd_has_data,
    input  wire [                      2*`TKY_XLEN-1:0] sq_fwd_data,
    input  wire [                  2*`TKY_SQ_IDX_W-1:0] sq_fwd_idx,
    input  wire [                                  1:0] sq_fwd_alias,
    input  wire [                  2*`TKY_SQ_IDX_W-1:0] sq_fwd_alias_idx,
    input  wire [               2*`TKY_MAX_THREADS-1:0] csb_fwd_cand,
    input  wire [    2*`TKY_MAX_THREADS*`TKY_PPN_W-1:0] csb_fwd_ppn,
    input  wire [               2*`TKY_MAX_THREADS-1:0] csb_fwd_covers,
    input  wire [     2*`TKY_MAX_THREADS*`TKY_XLEN-1:0] csb_fwd_data,
    input  wire [2*`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_fwd_idx,

    // MSHR and TLB miss ports
    output wire [                   1:0] miss_valid,
    output wire [      2*`TKY_TID_W-1:0] miss_tid,
    output wire [   2*`TKY_LQ_IDX_W-1:0] miss_lq_idx,
    output wire [2*`TKY_LINE_ADDR_W-1:0] miss_line,
    output wire [      2*`TKY_SET_W-1:0] miss_set,
    output wire [                   1:0] miss_kill,
    input  wire [ 2*`TKY_MISS_RSP_W-1:0] miss_rsp_kind,
    input  wire [ 2*`TKY_MSHR_IDX_W-1:0] miss_rsp_idx,
    output wire [                   1:0] hit_valid,
    output wire [      2*`TKY_TID_W-1:0] hit_tid,
    output wire [2*`TKY_LINE_ADDR_W-1:0] hit_line,
    output wire [                   1:0] walk_req_valid,
    output wire [      2*`TKY_TID_W-1:0] walk_req_tid,
    output wire [      2*`TKY_VPN_W-1:0] walk_req_vpn,
    output wire [     2*`TKY_ASID_W-1:0] walk_req_asid,
    input  wire [                   1:0] walk_rsp_accepted,
    input  wire [                   1:0] walk_rsp_full,
    input  wire [ 2*`TKY_WALK_IDX_W-1:0] walk_rsp_id,

    // PLRU, writeback, events and results
    output wire [                1:0] plru_valid,
    output wire [   2*`TKY_SET_W-1:0] plru_set,
    output wire [   2*`TKY_WAY_W-1:0] plru_way,
    output wire [                1:0] wb_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    output wire [                1:0] wb_park,
    output wire [  2*`TKY_PARK_W-1:0] wb_cause,
    output wire [2*`TKY_SQ_IDX_W-1:0] wb_wait,
    output wire [                1:0] wb_high,
    output wire [   2*`TKY_TID_W-1:0] evt_tid,
    output wire [                1:0] evt_done,
    output wire [                1:0] evt_miss,
    output wire [                1:0] evt_fwd,
    output wire [                1:0] m_ldwk_valid,
    output wire [   2*`TKY_TID_W-1:0] m_ldwk_tid,
    output wire [   2*`TKY_ROB_W-1:0] m_ldwk_rob,
    output wire [                1:0] m_ldcan_valid,
    output wire [                1:0] m_ldres_valid,
    output wire [   2*`TKY_TID_W-1:0] m_ldres_tid,
    output wire [   2*`TKY_ROB_W-1:0] m_ldres_rob,
    output wire [2*`TKY_LQ_IDX_W-1:0] m_ldres_lq_idx,
    output wire [ 2*`TKY_FAULT_W-1:0] m_ldres_fault,
    output wire [    2*`TKY_XLEN-1:0] m_ldres_data
);

  localparam PIPES = 2;

  wire [                  1:0] e1_valid;
  wire [  2*`TKY_LQ_IDX_W-1:0] e1_lq_idx;
  wire [     2*`TKY_TID_W-1:0] e1_tid;
  wire [     2*`TKY_ROB_W-1:0] e1_rob;
  wire [      2*`TKY_VA_W-1:0] e1_va;
  wire [2*`TKY_WORD_BYTES-1:0] e1_mask;
  wire [                  1:0] e1_split;
  wire [                  1:0] e1_high;
  wire [    2*`TKY_SIZE_W-1:0] e1_size;
  wire [                  1:0] e1_signed;
  wire [                  1:0] e1_issue;
  wire [                  1:0] e1_port;
  wire [   2*`TKY_FAULT_W-1:0] e1_prefault;
  wire [                  1:0] e1_pred;

  // Nothing is launched on a predicted address here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  1:0] lch_take;
  wire [                  1:0] wb_pred;
  wire [                  1:0] wb_pred_sent;
  wire [                  1:0] m_ldres_pred;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [                  1:0] peer_valid;
  wire [                  1:0] peer_park;
  wire [   2*`TKY_FAULT_W-1:0] peer_fault;
  wire [    2*`TKY_PARK_W-1:0] peer_cause;
  wire [  2*`TKY_SQ_IDX_W-1:0] peer_wait;
  wire [      2*`TKY_VA_W-1:0] peer_va;
  wire [      2*`TKY_XLEN-1:0] peer_word;

  tky_pipe_arb #(
      .THREADS(THREADS)
  ) u_arb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_ldis_valid          (s_ldis_valid),
      .s_ldis_ready          (s_ldis_ready),
      .s_ldis_lq_idx         (s_ldis_lq_idx),
      .s_ldis_base           (s_ldis_base),
      .s_ldis_offset         (s_ldis_offset),
      .s_ldis_tid            (s_ldis_tid),
      .s_ldis_rob            (s_ldis_rob),
      .s_ldis_size           (s_ldis_size),
      .s_ldis_signed         (s_ldis_signed),
      .rec_valid             (rec_valid),
      .rec_lq_idx            (rec_lq_idx),
      .rec_va                (rec_va),
      .rec_park              (rec_park),
      .rec_cause             (rec_cause),
      .rpl_valid             (rpl_valid),
      .rpl_lq_idx            (rpl_lq_idx),
      .rpl_tid               (rpl_tid),
      .rpl_rob               (rpl_rob),
      .rpl_va                (rpl_va),
      .rpl_size              (rpl_size),
      .rpl_signed            (rpl_signed),
      .rpl_prefault          (rpl_prefault),
      .rpl_prefault_va       (rpl_prefault_va),
      .rpl_take              (rpl_take),
      .lch_valid             (2'b00),
      .lch_lq_idx            ({2 * `TKY_LQ_IDX_W{1'b0}}),
      .lch_tid               ({2 * `TKY_TID_W{1'b0}}),
      .lch_rob               ({2 * `TKY_ROB_W{1'b0}}),
      .lch_va                ({2 * `TKY_VA_W{1'b0}}),
      .lch_size              ({2 * `TKY_SIZE_W{1'b0}}),
      .lch_signed            (2'b00),
      .lch_take              (lch_take),
      .ctrl_bank_busy_next   (ctrl_bank_busy_next),
      .ctrl_set_wr_next_valid(ctrl_set_wr_next_valid),
      .ctrl_set_wr_next_set  (ctrl_set_wr_next_set),
      .ctrl_set_wr_next_banks(ctrl_set_wr_next_banks),
      .flush_valid           (flush_valid),
      .flush_rob             (flush_rob),
      .e1_valid              (e1_valid),
      .e1_lq_idx             (e1_lq_idx),
      .e1_tid                (e1_tid),
      .e1_rob                (e1_rob),
      .e1_va                 (e1_va),
      .e1_mask               (e1_mask),
      .e1_split              (e1_split),
      .e1_high               (e1_high),
      .e1_size               (e1_size),
      .e1_signed             (e1_signed),
      .e1_prefault           (e1_prefault),
      .e1_pred               (e1_pred),
      .e1_issue              (e1_issue),
      .e1_port               (e1_port),
      .rd_en                 (rd_en),
      .rd_set                (rd_set),
      .rd_bank               (rd_bank)
  );

  // Search the stand-in SQ and CSB from the E1 registers, as the block does
  assign fwd_e1_valid = e1_valid;
  assign fwd_e1_tid = e1_tid;
  assign fwd_e1_rob = e1_rob;
  assign fwd_e1_va = {e1_va[`TKY_VA_W+3+:`TKY_PAGE_OFF_W-3], e1_va[3+:`TKY_PAGE_OFF_W-3]};
  assign fwd_e1_mask = e1_mask;

  // Pipe 1 feeds its high part to pipe 0, and nothing feeds pipe 1
  assign peer_valid[1] = 1'b0;
  assign peer_park[1] = 1'b0;
  assign peer_fault[`TKY_FAULT_W+:`TKY_FAULT_W] = `TKY_FAULT_NONE;
  assign peer_cause[`TKY_PARK_W+:`TKY_PARK_W] = `TKY_PARK_NONE;
  assign peer_wait[`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] = {`TKY_SQ_IDX_W{1'b0}};
  assign peer_va[`TKY_VA_W+:`TKY_VA_W] = {`TKY_VA_W{1'b0}};
  assign peer_word[`TKY_XLEN+:`TKY_XLEN] = {`TKY_XLEN{1'b0}};

  genvar p;
  generate
    for (p = 0; p < PIPES; p = p + 1) begin : g_pipe
      // Pipe 0 never holds a high part, so its peer outputs stay unread.
      /* verilator lint_off UNUSEDSIGNAL */
      wire                     out_valid;
      wire                     out_park;
      wire [ `TKY_FAULT_W-1:0] out_fault;
      wire [  `TKY_PARK_W-1:0] out_cause;
      wire [`TKY_SQ_IDX_W-1:0] out_wait;
      wire [    `TKY_VA_W-1:0] out_va;
      wire [    `TKY_XLEN-1:0] out_word;
      /* verilator lint_on UNUSEDSIGNAL */

      tky_ld_pipe u_pipe (
          .clk(clk),
          .rst_n(rst_n),
          .e1_valid(e1_valid[p]),
          .e1_lq_idx(e1_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .e1_tid(e1_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .e1_rob(e1_rob[p*`TKY_ROB_W+:`TKY_ROB_W]),
          .e1_va(e1_va[p*`TKY_VA_W+:`TKY_VA_W]),
          .e1_mask(e1_mask[p*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]),
          .e1_split(e1_split[p]),
          .e1_high(e1_high[p]),
          .e1_size(e1_size[p*`TKY_SIZE_W+:`TKY_SIZE_W]),
          .e1_signed(e1_signed[p]),
          .e1_prefault(e1_prefault[p*`TKY_FAULT_W+:`TKY_FAULT_W]),
          .e1_pred(e1_pred[p]),
          .e1_issue(e1_issue[p]),
          .e1_port(e1_port[p]),
          .issue_blocked(issue_blocked),
          .issue_verify(2'b00),
          .flush_valid(flush_valid),
          .flush_rob(flush_rob),
          .m_ldwk_valid(m_ldwk_valid[p]),
          .m_ldwk_tid(m_ldwk_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .m_ldwk_rob(m_ldwk_rob[p*`TKY_ROB_W+:`TKY_ROB_W]),
          .dtlb_valid(dtlb_valid[p]),
          .dtlb_tid(dtlb_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .dtlb_va(dtlb_va[p*`TKY_VA_W+:`TKY_VA_W]),
          .dtlb_hit(dtlb_hit[p]),
          .dtlb_ppn(dtlb_ppn[p*`TKY_PPN_W+:`TKY_PPN_W]),
          .dtlb_miss(dtlb_miss[p]),
          .dtlb_fault(dtlb_fault[p*`TKY_FAULT_W+:`TKY_FAULT_W]),
          .tag_rd_tags(tag_rd_tags[p*`TKY_ROW_TAG_BITS+:`TKY_ROW_TAG_BITS]),
          .data_rd_row(data_rd_row[p*`TKY_WAYS*`TKY_XLEN+:`TKY_WAYS*`TKY_XLEN]),
          .mesi_rd_set(mesi_rd_set[p*`TKY_SET_W+:`TKY_SET_W]),
          .mesi_rd_state(mesi_rd_state[p*`TKY_WAYS*`TKY_MESI_W+:`TKY_WAYS*`TKY_MESI_W]),
          .sq_fwd_cand(sq_fwd_cand[p]),
          .sq_fwd_ppn(sq_fwd_ppn[p*`TKY_PPN_W+:`TKY_PPN_W]),
          .sq_fwd_covers(sq_fwd_covers[p]),
          .sq_fwd_has_data(sq_fwd_has_data[p]),
          .sq_fwd_data(sq_fwd_data[p*`TKY_XLEN+:`TKY_XLEN]),
          .sq_fwd_idx(sq_fwd_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .sq_fwd_alias(sq_fwd_alias[p]),
          .sq_fwd_alias_idx(sq_fwd_alias_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .csb_fwd_cand(csb_fwd_cand[p*`TKY_MAX_THREADS+:`TKY_MAX_THREADS]),
          .csb_fwd_ppn(csb_fwd_ppn[p*`TKY_MAX_THREADS*`TKY_PPN_W+:`TKY_MAX_THREADS*`TKY_PPN_W]),
          .csb_fwd_covers(csb_fwd_covers[p*`TKY_MAX_THREADS+:`TKY_MAX_THREADS]),
          .csb_fwd_data(csb_fwd_data[p*`TKY_MAX_THREADS*`TKY_XLEN+:`TKY_MAX_THREADS*`TKY_XLEN]),
          .csb_fwd_idx      (csb_fwd_idx[p*`TKY_MAX_THREADS*`TKY_CSB_IDX_W+:`TKY_MAX_THREADS*`TKY_CSB_IDX_W]),
          .miss_valid(miss_valid[p]),
          .miss_tid(miss_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .miss_lq_idx(miss_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .miss_line(miss_line[p*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .miss_set(miss_set[p*`TKY_SET_W+:`TKY_SET_W]),
          .miss_kill(miss_kill[p]),
          .miss_rsp_kind(miss_rsp_kind[p*`TKY_MISS_RSP_W+:`TKY_MISS_RSP_W]),
          .miss_rsp_idx(miss_rsp_idx[p*`TKY_MSHR_IDX_W+:`TKY_MSHR_IDX_W]),
          .hit_valid(hit_valid[p]),
          .hit_tid(hit_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .hit_line(hit_line[p*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .walk_req_valid(walk_req_valid[p]),
          .walk_req_tid(walk_req_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .walk_req_vpn(walk_req_vpn[p*`TKY_VPN_W+:`TKY_VPN_W]),
          .walk_req_asid(walk_req_asid[p*`TKY_ASID_W+:`TKY_ASID_W]),
          .walk_rsp_accepted(walk_rsp_accepted[p]),
          .walk_rsp_full(walk_rsp_full[p]),
          .walk_rsp_id(walk_rsp_id[p*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W]),
          .ctx_asid(ctx_asid),
          .plru_valid(plru_valid[p]),
          .plru_set(plru_set[p*`TKY_SET_W+:`TKY_SET_W]),
          .plru_way(plru_way[p*`TKY_WAY_W+:`TKY_WAY_W]),
          .peer_out_valid(out_valid),
          .peer_out_park(out_park),
          .peer_out_fault(out_fault),
          .peer_out_cause(out_cause),
          .peer_out_wait(out_wait),
          .peer_out_va(out_va),
          .peer_out_word(out_word),
          .peer_in_valid(peer_valid[p]),
          .peer_in_park(peer_park[p]),
          .peer_in_fault(peer_fault[p*`TKY_FAULT_W+:`TKY_FAULT_W]),
          .peer_in_cause(peer_cause[p*`TKY_PARK_W+:`TKY_PARK_W]),
          .peer_in_wait(peer_wait[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .peer_in_va(peer_va[p*`TKY_VA_W+:`TKY_VA_W]),
          .peer_in_word(peer_word[p*`TKY_XLEN+:`TKY_XLEN]),
          .peer_in_pa({`TKY_PA_WORD_W{1'b0}}),
          .peer_in_mask({`TKY_WORD_BYTES{1'b0}}),
          .peer_in_fwd(1'b0),
          .peer_in_fwd_idx({`TKY_SQ_IDX_W{1'b0}}),
          .peer_in_retry(1'b0),
          .viol_retry(1'b0),
          .wb_valid(wb_valid[p]),
          .wb_lq_idx(wb_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .wb_park(wb_park[p]),
          .wb_cause(wb_cause[p*`TKY_PARK_W+:`TKY_PARK_W]),
          .wb_wait(wb_wait[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .wb_high(wb_high[p]),
          .wb_pred(wb_pred[p]),
          .wb_pred_sent(wb_pred_sent[p]),
          .evt_tid(evt_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .evt_done(evt_done[p]),
          .evt_miss(evt_miss[p]),
          .evt_fwd(evt_fwd[p]),
          .m_ldcan_valid(m_ldcan_valid[p]),
          .m_ldres_valid(m_ldres_valid[p]),
          .m_ldres_tid(m_ldres_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .m_ldres_rob(m_ldres_rob[p*`TKY_ROB_W+:`TKY_ROB_W]),
          .m_ldres_lq_idx(m_ldres_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .m_ldres_fault(m_ldres_fault[p*`TKY_FAULT_W+:`TKY_FAULT_W]),
          .m_ldres_data(m_ldres_data[p*`TKY_XLEN+:`TKY_XLEN]),
          .m_ldres_pred(m_ldres_pred[p])
      );

      if (p == 1) begin : g_peer
        assign peer_valid[0] = out_valid;
        assign peer_park[0] = out_park;
        assign peer_fault[0+:`TKY_FAULT_W] = out_fault;
        assign peer_cause[0+:`TKY_PARK_W] = out_cause;
        assign peer_wait[0+:`TKY_SQ_IDX_W] = out_wait;
        assign peer_va[0+:`TKY_VA_W] = out_va;
        assign peer_word[0+:`TKY_XLEN] = out_word;
      end
    end
  endgenerate

endmodule
