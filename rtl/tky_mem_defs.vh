// Tokay-LSU memory-side encodings

`ifndef TKY_MEM_DEFS_VH
`define TKY_MEM_DEFS_VH

// MSHR entry state
`define TKY_MSHR_ST_W       4
`define TKY_MSHR_FREE       4'd0
`define TKY_MSHR_EVICT      4'd1
`define TKY_MSHR_EVICTING   4'd2
`define TKY_MSHR_REQ        4'd4
`define TKY_MSHR_WAIT       4'd5
`define TKY_MSHR_HOLD       4'd6
`define TKY_MSHR_GACK       4'd7
`define TKY_MSHR_ERR        4'd8
`define TKY_MSHR_SHADOW     4'd9
`define TKY_MSHR_WAKE       4'd10

// Grant-ack hold limit and the shortest hold after an install
`define TKY_GACK_HOLD_W     5
`define TKY_GACK_HOLD_MAX   5'd16
`define TKY_GACK_HOLD_MIN   5'd2

// Drain starvation limit in refused cycles
`define TKY_DRAIN_STARVE_W  4
`define TKY_DRAIN_STARVE_MAX 4'd15

// Back-to-back drains to one set before a pause
`define TKY_DRAIN_STREAK_W  3
`define TKY_DRAIN_STREAK_MAX 3'd7

// Atomic passes through the control pipe
`define TKY_APASS_W         2
`define TKY_APASS_ACQUIRE   2'd0
`define TKY_APASS_WRITE     2'd1
`define TKY_APASS_SC        2'd2

// Line lock lengths in cycles. A held snoop also waits for the op in C1 to C3, so these
// leave four cycles to the 32 and 64 cycles promised at the ports.
`define TKY_LOCK_W          6
`define TKY_LOCK_AMO_LAST   6'd27
`define TKY_LOCK_LR_LAST    6'd59

// Drain-port tag of an atomic's ownership request
`define TKY_CSB_IDX_ATOMIC  3'd7

`endif
