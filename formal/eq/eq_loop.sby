[tasks]
base
check
cover

[options]
base: mode bmc
base: depth 40
check: mode prove
check: depth 3
cover: mode cover
cover: depth 40

[engines]
base: abc bmc3
check: smtbmc yices
cover: smtbmc yices

[script]
~cover: read_slang -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_loop.sv --top brd_formal_eq_loop
cover: read_slang -D BRD_FORMAL_EQ_COVER -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_loop.sv --top brd_formal_eq_loop
prep -top brd_formal_eq_loop
base: chformal -assert -remove c:l_*

[files]
rtl rtl
formal formal
