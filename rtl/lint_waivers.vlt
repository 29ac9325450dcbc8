`verilator_config

// Name observation interfaces as the specification does
lint_off -rule VARHIDDEN -file "*rtl/chl_hit_if.sv" -match "*'hit'*"
lint_off -rule VARHIDDEN -file "*rtl/chl_cand_if.sv" -match "*'cand'*"

// Keep package constants that only the testbench or one size uses
lint_off -rule UNUSEDPARAM -file "*rtl/chl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/chl_tier_pkg.sv" -match "*'SAMPLE_LIMIT'*"

// The memory engine forms the tier strobes from the request's part, and the checker compares
// them with the client's
lint_off -rule UNUSEDSIGNAL -file "*rtl/chl_tier_wr_if.sv" -match "*'strb'*"

// Use only the beat bits of the longest run a client asks for
lint_off -rule UNUSEDSIGNAL -file "*rtl/chl_mem_rd_if.sv" -match "*'rsp_beat'*"

// Keep tier constants that only the tier unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/chl_tier_pkg.sv"

// Check the reported tier tile position only in the sequencer's checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/chl_tier_done_if.sv" -match "*'tile_pos'*"

// Read only the channel bits of the built size in the tier unit
lint_off -rule UNUSEDSIGNAL -file "*rtl/chl_tier_beat_if.sv" -match "*'channel'*"
