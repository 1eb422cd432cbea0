// Control, status and counter registers

`include "tky_lsu_defs.vh"

module tky_csr #(
    parameter THREADS    = 2,
    parameter LQ_DEPTH   = 64,
    parameter SQ_DEPTH   = 48,
    parameter MSHR_COUNT = 16,
    parameter CTX_SLOTS  = 4
) (
    input wire clk,
    input wire rst_n,

    // APB register port
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`TKY_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TKY_APB_DATA_W-1:0] s_apb_pwdata,
    output wire                       s_apb_pready,
    output wire [`TKY_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // Partition floors and caps, thread 0 in the low bits
    output wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_floor,
    output wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_cap,
    output wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_floor,
    output wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_cap,
    output wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_floor,
    output wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_cap,
    input  wire [           `TKY_MAX_THREADS-1:0] mshr_floor_pending,

    // Speculation controls
    output wire [`TKY_MAX_THREADS*(`TKY_PRIV_M+1)-1:0] ssbd,
    output wire [                 `TKY_APB_DATA_W-1:0] clear_interval,
    output wire [      `TKY_MAX_THREADS*CTX_SLOTS-1:0] ctx_flush,

    // Sticky store error
    input wire                        store_err_valid,
    input wire [      `TKY_TID_W-1:0] store_err_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] store_err_line,

    // Event counts of this cycle, 2 bits per event
    input wire [`TKY_CNT_EVENTS*`TKY_EVT_COUNT_W-1:0] evt_count_t0,
    input wire [`TKY_CNT_EVENTS*`TKY_EVT_COUNT_W-1:0] evt_count_t1,

    output wire err_irq
);

  localparam ADDR_W = `TKY_APB_ADDR_W;
  localparam DATA_W = `TKY_APB_DATA_W;
  localparam FLOOR_W = `TKY_CNT_W;
  localparam SSBD_PER_THREAD = `TKY_PRIV_M + 1;
  localparam SSBD_W = 2 * SSBD_PER_THREAD;
  localparam FLUSH_W = 2 * CTX_SLOTS;
  localparam EVENTS = `TKY_CNT_EVENTS;
  localparam EVT_COUNT_W = `TKY_EVT_COUNT_W;
  localparam COUNTERS = `TKY_MAX_THREADS * EVENTS;
  localparam COUNT_W = 64;
  localparam COUNTER_ID_W = `TKY_EVT_W + 1;

  // Register fields
  localparam IRQ_STORE = 0;
  localparam ERR_STORE = 0;
  localparam ERR_THREAD = 1;
  localparam PART_FLOOR_LSB = 0;
  localparam PART_CAP_LSB = 16;
  localparam [SSBD_W-1:0] SSBD_MASK = (THREADS > 1) ? 8'hBB : 8'h0B;
  localparam [FLUSH_W-1:0] FLUSH_MASK = (THREADS > 1) ? {FLUSH_W{1'b1}} :
      {{CTX_SLOTS{1'b0}}, {CTX_SLOTS{1'b1}}};
  localparam [DATA_W-1:0] CLEAR_INTERVAL_RESET = 32'd50000;
  localparam [3:0] CNT_WINDOW_T0 = 4'h1;
  localparam [3:0] CNT_WINDOW_T1 = 4'h2;
  localparam [`TKY_EVT_W-1:0] EVENT_LIMIT = EVENTS;

  // Pool limits
  localparam [FLOOR_W:0] LQ_LIMIT = LQ_DEPTH[FLOOR_W:0];
  localparam [FLOOR_W:0] SQ_LIMIT = SQ_DEPTH[FLOOR_W:0];
  localparam [FLOOR_W:0] MSHR_LIMIT = MSHR_COUNT[FLOOR_W:0];
  localparam [FLOOR_W:0] SQ_FLOOR_LIMIT = SQ_LIMIT - `TKY_CMT_STORE_MAX;

  // Partition reset values
  localparam [FLOOR_W-1:0] LQ_FLOOR_RESET = 8;
  localparam [FLOOR_W-1:0] LQ_CAP_RESET = LQ_LIMIT[FLOOR_W-1:0];
  localparam [FLOOR_W-1:0] SQ_FLOOR_RESET = 8;
  localparam [FLOOR_W-1:0] SQ_CAP_RESET = SQ_FLOOR_LIMIT[FLOOR_W-1:0];
  localparam [FLOOR_W-1:0] MSHR_FLOOR_RESET = 2;
  localparam [FLOOR_W-1:0] MSHR_CAP_RESET = MSHR_LIMIT[FLOOR_W-1:0];

  // Partition registers, index 2 x pool + thread with pools LQ, SQ and MSHR
  localparam POOLS = 3;
  localparam PARTS = 2 * POOLS;
  localparam [1:0] POOL_SQ = 2'd1;
  localparam [1:0] POOL_MSHR = 2'd2;

  // Control registers
  reg     [          SSBD_W-1:0] ssbd_reg;
  reg     [          DATA_W-1:0] interval_reg;
  reg     [         FLUSH_W-1:0] flush_reg;
  reg                            err_reg;
  reg     [      `TKY_TID_W-1:0] err_tid_reg;
  reg     [`TKY_LINE_ADDR_W-1:0] err_line_reg;
  reg                            irq_en_reg;
  reg     [         FLOOR_W-1:0] floor_reg            [   0:PARTS-1];
  reg     [         FLOOR_W-1:0] cap_reg              [   0:PARTS-1];
  reg     [         COUNT_W-1:0] count_reg            [0:COUNTERS-1];

  // Setup-phase decode, registered for the access phase
  reg     [          DATA_W-1:0] rdata_reg;
  reg                            error_reg;
  reg     [          DATA_W-1:0] rdata_next;
  reg                            error_next;

  wire                           setup;
  wire                           write_now;
  wire    [          ADDR_W-1:0] addr;
  wire    [          DATA_W-1:0] wdata;
  wire    [         FLOOR_W-1:0] new_floor;
  wire    [         FLOOR_W-1:0] new_cap;
  wire                           counter_addr;
  wire                           counter_thread;
  wire    [      `TKY_EVT_W-1:0] counter_event;
  wire    [         COUNT_W-1:0] counter_value;
  wire                           part_thread;
  wire    [                 1:0] part_pool;
  wire    [                 2:0] part_index;
  wire    [                 2:0] part_other;
  wire    [           FLOOR_W:0] part_depth;
  wire    [           FLOOR_W:0] part_floor_limit;
  wire                           thread_present;
  wire                           err_clear;
  wire    [    COUNTER_ID_W-1:0] counter_id;
  wire                           counter_low_read;

  // High word of the counter whose low word was read last
  reg     [          DATA_W-1:0] high_latch_reg;
  reg     [    COUNTER_ID_W-1:0] high_latch_id_reg;
  reg                            high_latch_valid_reg;

  integer                        i;

  assign setup = s_apb_psel && !s_apb_penable;
  assign write_now = s_apb_psel && s_apb_penable && s_apb_pwrite && !error_reg;
  assign addr = s_apb_paddr;
  assign wdata = s_apb_pwdata;
  assign new_floor = wdata[PART_FLOOR_LSB+:FLOOR_W];
  assign new_cap = wdata[PART_CAP_LSB+:FLOOR_W];

  // Decode the counter windows, one per thread
  assign counter_addr = ((addr[ADDR_W-1:8] == CNT_WINDOW_T0) || (addr[ADDR_W-1:8] == CNT_WINDOW_T1)) &&
      (addr[7:3] < EVENT_LIMIT) && (addr[1:0] == 2'b00);
  assign counter_thread = (addr[ADDR_W-1:8] == CNT_WINDOW_T1);
  assign counter_event = addr[7:3];
  assign counter_id = {counter_thread, counter_event};
  assign counter_value = count_reg[counter_thread*EVENTS+counter_event];
  assign counter_low_read = setup && counter_addr && !s_apb_pwrite && !addr[2] &&
      (!counter_thread || (THREADS > 1));
  assign part_thread = addr[4];
  assign part_pool = addr[3:2];
  assign part_index = {part_pool, part_thread};
  assign part_other = {part_pool, !part_thread};
  assign part_depth = (part_pool == POOL_SQ) ? SQ_LIMIT : (part_pool == POOL_MSHR) ? MSHR_LIMIT : LQ_LIMIT;
  assign part_floor_limit = (part_pool == POOL_SQ) ? SQ_FLOOR_LIMIT : part_depth;
  assign thread_present = (THREADS > 1) || !part_thread;

  // Check a partition write against both threads
  function automatic part_refused;
    input [FLOOR_W-1:0] floor_value;
    input [FLOOR_W-1:0] cap_value;
    input [FLOOR_W-1:0] other_floor;
    input [FLOOR_W:0] depth;
    input [FLOOR_W:0] floor_limit;
    begin
      part_refused = (floor_value > cap_value) || ({1'b0, cap_value} > depth) ||
          ({1'b0, floor_value} > floor_limit) ||
          (({1'b0, floor_value} + {1'b0, other_floor}) > depth);
    end
  endfunction

  // Decode the read data and error response
  always @(*) begin
    rdata_next = {DATA_W{1'b0}};
    error_next = 1'b0;
    if (counter_addr) begin
      if (counter_thread && (THREADS < 2)) begin
        error_next = 1'b1;
      end else begin
        error_next = s_apb_pwrite;
        if (!addr[2]) rdata_next = counter_value[DATA_W-1:0];
        else if (high_latch_valid_reg && (high_latch_id_reg == counter_id))
          rdata_next = high_latch_reg;
        else rdata_next = counter_value[COUNT_W-1:DATA_W];
      end
    end else begin
      case (addr)
        `TKY_REG_ID: begin
          rdata_next = `TKY_ID_VALUE;
          error_next = s_apb_pwrite;
        end
        `TKY_REG_CTRL, `TKY_REG_IRQ_ENABLE: begin
          rdata_next[IRQ_STORE] = irq_en_reg;
        end
        `TKY_REG_STATUS: begin
          rdata_next[`TKY_MAX_THREADS-1:0] = mshr_floor_pending;
          error_next = s_apb_pwrite;
        end
        `TKY_REG_SSBD: begin
          rdata_next[SSBD_W-1:0] = ssbd_reg;
        end
        `TKY_REG_CLEAR_INTERVAL: begin
          rdata_next = interval_reg;
        end
        `TKY_REG_CTX_FLUSH: begin
          rdata_next = {DATA_W{1'b0}};
        end
        `TKY_REG_ERR_STATUS: begin
          rdata_next[ERR_STORE]  = err_reg;
          rdata_next[ERR_THREAD] = err_tid_reg;
        end
        `TKY_REG_ERR_ADDR_LO: begin
          rdata_next = {err_line_reg[DATA_W-7:0], 6'b000000};
          error_next = s_apb_pwrite;
        end
        `TKY_REG_ERR_ADDR_HI: begin
          rdata_next[`TKY_PA_W-DATA_W-1:0] = err_line_reg[`TKY_LINE_ADDR_W-1:DATA_W-6];
          error_next = s_apb_pwrite;
        end
        `TKY_REG_T0_LQ_PART, `TKY_REG_T1_LQ_PART, `TKY_REG_T0_SQ_PART, `TKY_REG_T1_SQ_PART,
        `TKY_REG_T0_MSHR_PART, `TKY_REG_T1_MSHR_PART: begin
          if (!thread_present) begin
            error_next = 1'b1;
          end else begin
            rdata_next[PART_FLOOR_LSB+:FLOOR_W] = floor_reg[part_index];
            rdata_next[PART_CAP_LSB+:FLOOR_W] = cap_reg[part_index];
            error_next = s_apb_pwrite && part_refused(new_floor, new_cap, floor_reg[part_other],
                                                      part_depth, part_floor_limit);
          end
        end
        default: begin
          error_next = 1'b1;
        end
      endcase
    end
  end

  // Register the response
  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= {DATA_W{1'b0}};
      error_reg <= 1'b0;
    end else if (setup) begin
      rdata_reg <= rdata_next;
      error_reg <= error_next;
    end
  end

  // Drive PREADY from the reset so that the port takes no transfer in reset and never waits
  // out of it.
  assign s_apb_pready  = rst_n;
  assign s_apb_prdata  = rdata_reg;
  assign s_apb_pslverr = error_reg;

  // Write the control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ssbd_reg     <= {SSBD_W{1'b0}};
      interval_reg <= CLEAR_INTERVAL_RESET;
      irq_en_reg   <= 1'b0;
      floor_reg[0] <= LQ_FLOOR_RESET;
      cap_reg[0]   <= LQ_CAP_RESET;
      floor_reg[2] <= SQ_FLOOR_RESET;
      cap_reg[2]   <= SQ_CAP_RESET;
      floor_reg[4] <= MSHR_FLOOR_RESET;
      cap_reg[4]   <= MSHR_CAP_RESET;
      floor_reg[1] <= (THREADS > 1) ? LQ_FLOOR_RESET : {FLOOR_W{1'b0}};
      cap_reg[1]   <= (THREADS > 1) ? LQ_CAP_RESET : {FLOOR_W{1'b0}};
      floor_reg[3] <= (THREADS > 1) ? SQ_FLOOR_RESET : {FLOOR_W{1'b0}};
      cap_reg[3]   <= (THREADS > 1) ? SQ_CAP_RESET : {FLOOR_W{1'b0}};
      floor_reg[5] <= (THREADS > 1) ? MSHR_FLOOR_RESET : {FLOOR_W{1'b0}};
      cap_reg[5]   <= (THREADS > 1) ? MSHR_CAP_RESET : {FLOOR_W{1'b0}};
    end else if (write_now) begin
      case (addr)
        `TKY_REG_CTRL, `TKY_REG_IRQ_ENABLE: begin
          irq_en_reg <= wdata[IRQ_STORE];
        end
        `TKY_REG_SSBD: begin
          ssbd_reg <= wdata[SSBD_W-1:0] & SSBD_MASK;
        end
        `TKY_REG_CLEAR_INTERVAL: begin
          interval_reg <= wdata;
        end
        `TKY_REG_T0_LQ_PART, `TKY_REG_T1_LQ_PART, `TKY_REG_T0_SQ_PART, `TKY_REG_T1_SQ_PART,
        `TKY_REG_T0_MSHR_PART, `TKY_REG_T1_MSHR_PART: begin
          floor_reg[part_index] <= new_floor;
          cap_reg[part_index]   <= new_cap;
        end
        default: begin
        end
      endcase
    end
  end

  // Pulse the context flushes for one cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg <= {FLUSH_W{1'b0}};
    end else if (write_now && (addr == `TKY_REG_CTX_FLUSH)) begin
      flush_reg <= wdata[FLUSH_W-1:0] & FLUSH_MASK;
    end else begin
      flush_reg <= {FLUSH_W{1'b0}};
    end
  end

  // Capture the first store error with its thread and line
  assign err_clear = write_now && (addr == `TKY_REG_ERR_STATUS) && wdata[ERR_STORE];

  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= 1'b0;
    end else if (store_err_valid) begin
      err_reg <= 1'b1;
    end else if (err_clear) begin
      err_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_tid_reg  <= {`TKY_TID_W{1'b0}};
      err_line_reg <= {`TKY_LINE_ADDR_W{1'b0}};
    end else if (store_err_valid && (!err_reg || err_clear)) begin
      err_tid_reg  <= (THREADS > 1) ? store_err_tid : {`TKY_TID_W{1'b0}};
      err_line_reg <= store_err_line;
    end
  end

  assign err_irq = err_reg && irq_en_reg;

  // Register the event counts to keep the event logic out of the counter adders
  reg [EVENTS*EVT_COUNT_W-1:0] evt_t0_reg;
  reg [EVENTS*EVT_COUNT_W-1:0] evt_t1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_t0_reg <= {(EVENTS * EVT_COUNT_W) {1'b0}};
      evt_t1_reg <= {(EVENTS * EVT_COUNT_W) {1'b0}};
    end else begin
      evt_t0_reg <= evt_count_t0;
      evt_t1_reg <= (THREADS > 1) ? evt_count_t1 : {(EVENTS * EVT_COUNT_W) {1'b0}};
    end
  end

  // Add each cycle's event counts
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        count_reg[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < EVENTS; i = i + 1) begin
        count_reg[i] <= count_reg[i] +
            {{(COUNT_W - EVT_COUNT_W) {1'b0}}, evt_t0_reg[i*EVT_COUNT_W+:EVT_COUNT_W]};
        count_reg[EVENTS+i] <= count_reg[EVENTS+i] +
            {{(COUNT_W - EVT_COUNT_W) {1'b0}}, evt_t1_reg[i*EVT_COUNT_W+:EVT_COUNT_W]};
      end
    end
  end

  // Latch the high word at a low-word read so that the pair reads one 64-bit value
  always @(posedge clk) begin
    if (!rst_n) begin
      high_latch_valid_reg <= 1'b0;
      high_latch_id_reg <= {COUNTER_ID_W{1'b0}};
      high_latch_reg <= {DATA_W{1'b0}};
    end else if (counter_low_read) begin
      high_latch_valid_reg <= 1'b1;
      high_latch_id_reg <= counter_id;
      high_latch_reg <= counter_value[COUNT_W-1:DATA_W];
    end
  end

  // Drive the outputs
  assign part_lq_floor = {floor_reg[1], floor_reg[0]};
  assign part_lq_cap = {cap_reg[1], cap_reg[0]};
  assign part_sq_floor = {floor_reg[3], floor_reg[2]};
  assign part_sq_cap = {cap_reg[3], cap_reg[2]};
  assign part_mshr_floor = {floor_reg[5], floor_reg[4]};
  assign part_mshr_cap = {cap_reg[5], cap_reg[4]};
  assign ssbd = ssbd_reg;
  assign clear_interval = interval_reg;
  assign ctx_flush = flush_reg;

endmodule
