`verilator_config
// Lint waivers, each with its reason

// The generated packages hold the whole field and code tables. The RTL takes
// its sizes from brd_cfg_pkg and needs no logarithm table, so CODE_Z and
// GF_LOG are never read.
lint_off -rule UNUSEDPARAM -file "*/brd_code_*pkg.sv" -match "*'CODE_Z'*"
lint_off -rule UNUSEDPARAM -file "*/brd_gf_pkg.sv" -match "*'GF_LOG'*"
