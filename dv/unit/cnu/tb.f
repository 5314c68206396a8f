// brd_cnu testbench at the shipped configuration
-f rtl/brd_cfg.f
-f dv/unit/cnu/sources.f
