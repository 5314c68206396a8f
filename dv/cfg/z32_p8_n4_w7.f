// Test configuration Z = 32, P = 8, n_m = 4, W_m = 7
dv/cfg/brd_cfg_z32_p8_n4_w7_pkg.sv
dv/cfg/brd_code_z32_c30_pkg.sv
