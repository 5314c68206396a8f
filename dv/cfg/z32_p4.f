dv/cfg/brd_cfg_z32_p4_pkg.sv
dv/cfg/brd_code_z32_c30_pkg.sv
