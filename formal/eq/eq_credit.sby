[tasks]
base
check
cover

[options]
base: mode bmc
base: depth 30
check: mode prove
check: depth 2
cover: mode cover
cover: depth 76
cover: skip 73

[engines]
base: abc bmc3
check: smtbmc yices
cover: smtbmc yices

[script]
~cover: read_slang -D BRD_FORMAL_EQ_CREDIT -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_frame.sv --top brd_formal_eq_frame
cover: read_slang -D BRD_FORMAL_EQ_CREDIT -D BRD_FORMAL_EQ_COVER -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_frame.sv --top brd_formal_eq_frame
prep -top brd_formal_eq_frame
memory_map
opt_clean
base: chformal -assert -remove c:l_*

[files]
rtl rtl
formal formal
