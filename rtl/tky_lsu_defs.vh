// Tokay-LSU shared definitions

`ifndef TKY_LSU_DEFS_VH
`define TKY_LSU_DEFS_VH

// Datapath widths
`define TKY_XLEN            64
`define TKY_VA_W            64
`define TKY_SV39_W          39
`define TKY_PA_W            56
`define TKY_PPN_W           44
`define TKY_VPN_W           27
`define TKY_PAGE_OFF_W      12
`define TKY_ASID_W          16
`define TKY_PC_W            64
`define TKY_OFFSET_W        12
`define TKY_PAGE_TAG_W      8

// Line, word and array geometry
`define TKY_LINE_BYTES      64
`define TKY_LINE_BITS       512
`define TKY_LINE_ADDR_W     50
`define TKY_BEAT_BITS       256
`define TKY_WORD_BYTES      8
`define TKY_SETS            64
`define TKY_SET_W           6
`define TKY_WAYS            8
`define TKY_WAY_W           3
`define TKY_BANKS           8
`define TKY_BANK_W          3
`define TKY_TAG_W           44
`define TKY_ROW_TAG_BITS    352
`define TKY_MESI_W          2
`define TKY_PLRU_W          7

// Queue and index widths (fixed at the widest build)
`define TKY_TID_W           1
`define TKY_MAX_THREADS     2
`define TKY_ROB_W           8
`define TKY_LQ_IDX_W        6
`define TKY_SQ_IDX_W        6
`define TKY_MSHR_IDX_W      4
`define TKY_WBB_ENTRIES     4
`define TKY_WBB_IDX_W       2
`define TKY_CSB_PER_THREAD  6
`define TKY_CSB_IDX_W       3
`define TKY_CMT_STORE_MAX   8
`define TKY_CNT_W           7
`define TKY_DTLB_ENTRIES    48
`define TKY_WALKS           2
`define TKY_WALK_IDX_W      1
`define TKY_L2_ID_W         4

// Access size
`define TKY_SIZE_W          2
`define TKY_SIZE_B          2'd0
`define TKY_SIZE_H          2'd1
`define TKY_SIZE_W32        2'd2
`define TKY_SIZE_D          2'd3

// Store-slot operation
`define TKY_SOP_W           3
`define TKY_SOP_STORE       3'd0
`define TKY_SOP_AMO         3'd1
`define TKY_SOP_LR          3'd2
`define TKY_SOP_SC          3'd3
`define TKY_SOP_FENCE       3'd4

// AMO function
`define TKY_AMO_W           4
`define TKY_AMO_SWAP        4'd0
`define TKY_AMO_ADD         4'd1
`define TKY_AMO_XOR         4'd2
`define TKY_AMO_AND         4'd3
`define TKY_AMO_OR          4'd4
`define TKY_AMO_MIN         4'd5
`define TKY_AMO_MAX         4'd6
`define TKY_AMO_MINU        4'd7
`define TKY_AMO_MAXU        4'd8

// Privilege
`define TKY_PRIV_W          2
`define TKY_PRIV_U          2'd0
`define TKY_PRIV_S          2'd1
`define TKY_PRIV_M          2'd3

// Fault cause
`define TKY_FAULT_W         2
`define TKY_FAULT_NONE      2'd0
`define TKY_FAULT_PAGE      2'd1
`define TKY_FAULT_ACCESS    2'd2
`define TKY_FAULT_MISALIGN  2'd3

// Replay cause
`define TKY_RPL_W           2
`define TKY_RPL_ORDER       2'd0
`define TKY_RPL_LDLD        2'd1
`define TKY_RPL_ADDR        2'd2
`define TKY_RPL_RECLAIM     2'd3

// Load park cause (LQ entry wait reason)
`define TKY_PARK_W          4
`define TKY_PARK_NONE       4'd0
`define TKY_PARK_STORES     4'd1
`define TKY_PARK_ARB        4'd2
`define TKY_PARK_BANK       4'd3
`define TKY_PARK_TLB        4'd4
`define TKY_PARK_WALK_FULL  4'd5
`define TKY_PARK_MISS       4'd6
`define TKY_PARK_MSHR_FULL  4'd7
`define TKY_PARK_FWD_DATA   4'd8
`define TKY_PARK_PARTIAL    4'd9
`define TKY_PARK_ALIAS      4'd10
`define TKY_PARK_CSB        4'd11
`define TKY_PARK_FENCE      4'd12
`define TKY_PARK_VERIFY     4'd13
`define TKY_PARK_RETRY      4'd14

// Context slots and predictor geometry
`define TKY_CTX_SLOTS       4
`define TKY_CTX_W           2
`define TKY_MDP_ENTRIES     1024
`define TKY_MDP_IDX_W       10
`define TKY_SSID_W          7
`define TKY_STORE_SETS      32

// Dependence predictor store distance, wait confidence and sticky alias rule
`define TKY_MDP_TAG_W       8
`define TKY_MDP_SEQ_W       6
`define TKY_MDP_DIST_W      3
`define TKY_MDP_CONF_W      2
`define TKY_MDP_CONF_UP     3
`define TKY_MDP_CONF_DOWN   1
`define TKY_MDP_CONF_WAIT   2
`define TKY_MDP_STICKY      2
`define TKY_MDP_VIOL_W      2
`define TKY_LAP_ENTRIES     256
`define TKY_LAP_IDX_W       8
`define TKY_LAP_SET_W       5
`define TKY_LAP_TAG_W       12
`define TKY_LAP_STRIDE_W    16

// Load-address predictor confidence
`define TKY_LAP_ST_W        2
`define TKY_LAP_INIT        2'd0
`define TKY_LAP_TRANSIENT   2'd1
`define TKY_LAP_STEADY      2'd2

// Physical word address of a load or store part (PA[55:3])
`define TKY_PA_WORD_W       53

// MESI state
`define TKY_MESI_I          2'd0
`define TKY_MESI_S          2'd1
`define TKY_MESI_E          2'd2
`define TKY_MESI_M          2'd3

// L2 request channel
`define TKY_L2_REQ_W        2
`define TKY_L2_READ_SHARED  2'd0
`define TKY_L2_READ_UNIQUE  2'd1
`define TKY_L2_UPGRADE      2'd2
`define TKY_L2_WRITEBACK    2'd3

// L2 response channel
`define TKY_L2_RSP_W        2
`define TKY_L2_RSP_DATA     2'd0
`define TKY_L2_RSP_UPG_ACK  2'd1
`define TKY_L2_RSP_WB_ACK   2'd2

// L2 snoop channel
`define TKY_L2_SNP_W        1
`define TKY_L2_SNP_SHARED   1'b0
`define TKY_L2_SNP_INVAL    1'b1

// L2 snoop response channel
`define TKY_L2_SRSP_W       1
`define TKY_L2_SRSP_ACK     1'b0
`define TKY_L2_SRSP_DATA    1'b1

// TLB miss port
`define TKY_PGSZ_W          2
`define TKY_PGSZ_4K         2'd0
`define TKY_PGSZ_2M         2'd1
`define TKY_PGSZ_1G         2'd2
`define TKY_TLB_FLT_W       2
`define TKY_TLB_FLT_NONE    2'd0
`define TKY_TLB_FLT_PAGE    2'd1
`define TKY_TLB_FLT_ACCESS  2'd2

// PTE permission bits as laid out in the PTE
`define TKY_PTE_PERM_W      8
`define TKY_PTE_V           0
`define TKY_PTE_R           1
`define TKY_PTE_W           2
`define TKY_PTE_X           3
`define TKY_PTE_U           4
`define TKY_PTE_G           5
`define TKY_PTE_A           6
`define TKY_PTE_D           7

// Register port
`define TKY_APB_ADDR_W      12
`define TKY_APB_DATA_W      32

// Register map
`define TKY_REG_ID              12'h000
`define TKY_REG_CTRL            12'h004
`define TKY_REG_STATUS          12'h008
`define TKY_REG_SSBD            12'h00C
`define TKY_REG_CLEAR_INTERVAL  12'h010
`define TKY_REG_CTX_FLUSH       12'h014
`define TKY_REG_ERR_STATUS      12'h018
`define TKY_REG_ERR_ADDR_LO     12'h01C
`define TKY_REG_ERR_ADDR_HI     12'h020
`define TKY_REG_IRQ_ENABLE      12'h024
`define TKY_REG_T0_LQ_PART      12'h040
`define TKY_REG_T0_SQ_PART      12'h044
`define TKY_REG_T0_MSHR_PART    12'h048
`define TKY_REG_T1_LQ_PART      12'h050
`define TKY_REG_T1_SQ_PART      12'h054
`define TKY_REG_T1_MSHR_PART    12'h058
`define TKY_REG_CNT_BASE        12'h100
`define TKY_REG_CNT_THREAD_STRIDE 12'h100
`define TKY_ID_MAGIC            16'h544B
`define TKY_ID_MAJOR            8'd1
`define TKY_ID_MINOR            8'd0
`define TKY_ID_VALUE            {`TKY_ID_MAGIC, `TKY_ID_MAJOR, `TKY_ID_MINOR}

// Event counters per thread, each 64 bits read as two words
`define TKY_CNT_EVENTS          20
`define TKY_EVT_W               5
`define TKY_EVT_COUNT_W         3
`define TKY_EVT_LOAD_DONE       5'd0
`define TKY_EVT_STORE_CMT       5'd1
`define TKY_EVT_LOAD_MISS       5'd2
`define TKY_EVT_STORE_MISS      5'd3
`define TKY_EVT_RPL_ORDER       5'd4
`define TKY_EVT_RPL_LDLD        5'd5
`define TKY_EVT_FWD             5'd6
`define TKY_EVT_DTLB_MISS       5'd7
`define TKY_EVT_RPL_ADDR        5'd8
`define TKY_EVT_RPL_RECLAIM     5'd9
`define TKY_EVT_LOAD_EARLY      5'd10
`define TKY_EVT_LOAD_HELD       5'd11
`define TKY_EVT_PRED_LAUNCH     5'd12
`define TKY_EVT_ADDR_MISPRED    5'd13
`define TKY_EVT_SNOOP           5'd14
`define TKY_EVT_AMO             5'd15
`define TKY_EVT_SC_FAIL         5'd16
`define TKY_EVT_RECLAIM_REQ     5'd17
`define TKY_EVT_LQ_NO_CREDIT    5'd18
`define TKY_EVT_SQ_NO_CREDIT    5'd19

// MSHR miss port response
`define TKY_MISS_RSP_W      2
`define TKY_MISS_ALLOC      2'd0
`define TKY_MISS_JOIN       2'd1
`define TKY_MISS_RETRY      2'd2
`define TKY_MISS_FULL       2'd3

// Control pipe op kind
`define TKY_COP_W           3
`define TKY_COP_NONE        3'd0
`define TKY_COP_FILL        3'd1
`define TKY_COP_SNOOP       3'd2
`define TKY_COP_ATOMIC      3'd3
`define TKY_COP_EVICT       3'd4
`define TKY_COP_DRAIN       3'd5

`endif
