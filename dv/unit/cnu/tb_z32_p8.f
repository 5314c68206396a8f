// brd_cnu testbench at configuration z32_p8
-f dv/cfg/z32_p8.f
-f dv/unit/cnu/sources.f
