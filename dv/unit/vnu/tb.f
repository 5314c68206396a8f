// brd_vnu testbench at the shipped configuration
-f rtl/brd_cfg.f
-f dv/unit/vnu/sources.f
