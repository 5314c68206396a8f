dv/cfg/brd_cfg_z64_p16_pkg.sv
dv/cfg/brd_code_z64_c30_pkg.sv
