dv/cfg/brd_cfg_z16_p16_pkg.sv
dv/cfg/brd_code_z16_c30_pkg.sv
