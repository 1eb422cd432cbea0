`verilator_config
// Lint waivers, each with its reason

// Every atomic runs after the older stores have drained and holds younger loads until it
// completes, so it acts as if both aq and rl were set and the bits have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_lsu.v" -match "*'s_disp_st_aqrl'*"

// SFENCE.VMA needs only the VPN bits of its address
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_lsu.v" -match "*'s_sfence_va'*"

// The SQ takes its index from the offered slot index, so the one-hot SQ allocation vector is read
// only by the allocator's checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_lsu.v" -match "*'sq_alloc'*"

// MSHRs match by line, so the load pipe's LQ index and set on the miss port have no reader there
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_lsu.v" -match "*'miss_lq_idx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_lsu.v" -match "*'miss_set'*"

// The store pipe treats a miss that is not accepted as full, so it takes no separate full flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_lsu.v" -match "*'walk_rsp_full'*"

// Pipe 0 never hands a high part to pipe 1, so its split outputs have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_lsu.v" -match "*'peer_out_*"

// The dependence predictor hashes store PC bits 23:1 into its index and tag, so bit 0 and the
// upper bits have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_mdp_lookup.v" -match "*'s_disp_st_pc'*"

// The replay port merges the load-load picks one by one, so the combined load-load
// candidate is read only by its checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/tky_rpl.v" -match "*'ldld_cand_*"

// LQ indices are 6 bits in every build, and a 32-entry LQ selects its entries with the low 5 bits
lint_off -rule WIDTHTRUNC -file "*rtl/tky_lq_pred*.v" -match "*requires 5 bit index, not 6 bits*"
lint_off -rule WIDTHTRUNC -file "*rtl/tky_lap*.v" -match "*requires 5 bit index, not 6 bits*"
lint_off -rule WIDTHTRUNC -file "*rtl/tky_rpl_ldld.v" -match "*requires 5 bit index, not 6 bits*"

// The flop build of the RAM wrapper has no use for the macro request
lint_off -rule UNUSEDPARAM -file "*rtl/tky_ram_1r1w.v" -match "*'MACRO'*"
