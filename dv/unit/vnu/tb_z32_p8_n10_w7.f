// brd_vnu testbench at configuration z32_p8_n10_w7
-f dv/cfg/z32_p8_n10_w7.f
-f dv/unit/vnu/sources.f
