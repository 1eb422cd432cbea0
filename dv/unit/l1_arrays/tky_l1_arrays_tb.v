// L1 arrays testbench top

`include "tky_lsu_defs.vh"

module tky_l1_arrays_tb (
    input wire clk,
    input wire rst_n,

    // Tag array
    input  wire [                    2:0] tag_rd_en,
    input  wire [       3*`TKY_SET_W-1:0] tag_rd_set,
    output wire [3*`TKY_ROW_TAG_BITS-1:0] tag_rd_tags,
    input  wire                           tag_wr_en,
    input  wire [         `TKY_SET_W-1:0] tag_wr_set,
    input  wire [          `TKY_WAYS-1:0] tag_wr_way_mask,
    input  wire [         `TKY_TAG_W-1:0] tag_wr_tag,

    // Data banks
    input  wire [                          1:0] data_rd_en,
    input  wire [            2*`TKY_BANK_W-1:0] data_rd_bank,
    input  wire [             2*`TKY_SET_W-1:0] data_rd_set,
    output wire [         2*`TKY_LINE_BITS-1:0] data_pipe_rd_data,
    input  wire [               `TKY_BANKS-1:0] data_ctrl_rd_en_banks,
    input  wire [               `TKY_SET_W-1:0] data_ctrl_rd_set,
    output wire [`TKY_BANKS*`TKY_LINE_BITS-1:0] data_ctrl_rd_data,
    input  wire [               `TKY_BANKS-1:0] data_wr_en,
    input  wire [               `TKY_SET_W-1:0] data_wr_set,
    input  wire [`TKY_BANKS*`TKY_LINE_BITS-1:0] data_wr_mask,
    input  wire [`TKY_BANKS*`TKY_LINE_BITS-1:0] data_wr_data,

    // MESI and PLRU state
    input  wire [           2*`TKY_SET_W-1:0] state_ld_set,
    output wire [2*`TKY_WAYS*`TKY_MESI_W-1:0] state_ld_mesi,
    input  wire [             `TKY_SET_W-1:0] state_ctrl_set,
    output wire [  `TKY_WAYS*`TKY_MESI_W-1:0] state_ctrl_mesi,
    output wire [            `TKY_PLRU_W-1:0] state_ctrl_plru,
    input  wire                               state_mesi_wr_en,
    input  wire [             `TKY_SET_W-1:0] state_mesi_wr_set,
    input  wire [             `TKY_WAY_W-1:0] state_mesi_wr_way,
    input  wire [            `TKY_MESI_W-1:0] state_mesi_wr_state,
    input  wire [                        1:0] state_ld_touch_valid,
    input  wire [           2*`TKY_SET_W-1:0] state_ld_touch_set,
    input  wire [           2*`TKY_WAY_W-1:0] state_ld_touch_way,
    input  wire                               state_ctrl_touch_valid,
    input  wire [             `TKY_SET_W-1:0] state_ctrl_touch_set,
    input  wire [             `TKY_WAY_W-1:0] state_ctrl_touch_way
);

  tky_l1_tag u_tag (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (tag_rd_en),
      .rd_set     (tag_rd_set),
      .rd_tags    (tag_rd_tags),
      .wr_en      (tag_wr_en),
      .wr_set     (tag_wr_set),
      .wr_way_mask(tag_wr_way_mask),
      .wr_tag     (tag_wr_tag)
  );

  tky_l1_data u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (data_rd_en),
      .rd_bank         (data_rd_bank),
      .rd_set          (data_rd_set),
      .pipe_rd_data    (data_pipe_rd_data),
      .ctrl_rd_en_banks(data_ctrl_rd_en_banks),
      .ctrl_rd_set     (data_ctrl_rd_set),
      .ctrl_rd_data    (data_ctrl_rd_data),
      .wr_en           (data_wr_en),
      .wr_set          (data_wr_set),
      .wr_mask         (data_wr_mask),
      .wr_data         (data_wr_data)
  );

  tky_l1_state u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .ld_set          (state_ld_set),
      .ld_mesi         (state_ld_mesi),
      .ctrl_set        (state_ctrl_set),
      .ctrl_mesi       (state_ctrl_mesi),
      .ctrl_plru       (state_ctrl_plru),
      .mesi_wr_en      (state_mesi_wr_en),
      .mesi_wr_set     (state_mesi_wr_set),
      .mesi_wr_way     (state_mesi_wr_way),
      .mesi_wr_state   (state_mesi_wr_state),
      .ld_touch_valid  (state_ld_touch_valid),
      .ld_touch_set    (state_ld_touch_set),
      .ld_touch_way    (state_ld_touch_way),
      .ctrl_touch_valid(state_ctrl_touch_valid),
      .ctrl_touch_set  (state_ctrl_touch_set),
      .ctrl_touch_way  (state_ctrl_touch_way)
  );

endmodule
