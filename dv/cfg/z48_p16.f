dv/cfg/brd_cfg_z48_p16_pkg.sv
dv/cfg/brd_code_z48_c30_pkg.sv
