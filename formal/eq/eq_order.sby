[tasks]
check
cover

[options]
check: mode bmc
check: depth 29
cover: mode cover
cover: depth 32

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
~cover: read_slang -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_frame.sv --top brd_formal_eq_frame
cover: read_slang -D BRD_FORMAL_EQ_COVER -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_frame.sv --top brd_formal_eq_frame
prep -top brd_formal_eq_frame
memory_map
opt_clean

[files]
rtl rtl
formal formal
