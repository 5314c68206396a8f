dv/cfg/brd_cfg_z4_p2_c4_pkg.sv
dv/cfg/brd_code_z4_c4_pkg.sv
