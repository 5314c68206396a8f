// brd_vnu testbench at configuration z32_p8
-f dv/cfg/z32_p8.f
-f dv/unit/vnu/sources.f
