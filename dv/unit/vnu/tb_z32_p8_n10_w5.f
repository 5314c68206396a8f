// brd_vnu testbench at configuration z32_p8_n10_w5
-f dv/cfg/z32_p8_n10_w5.f
-f dv/unit/vnu/sources.f
