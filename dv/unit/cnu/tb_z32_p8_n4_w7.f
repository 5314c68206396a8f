// brd_cnu testbench at configuration z32_p8_n4_w7
-f dv/cfg/z32_p8_n4_w7.f
-f dv/unit/cnu/sources.f
