[tasks]
base
check
sectors cover
reuse cover

[options]
base: mode bmc
base: depth 24
check: mode prove
check: depth 1
cover: mode cover
sectors: depth 32
reuse: depth 44
reuse: skip 43

[engines]
base: abc bmc3
check: smtbmc bitwuzla
cover: smtbmc yices

[script]
~cover: read_slang -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_frame.sv --top brd_formal_eq_frame
sectors: read_slang -D BRD_FORMAL_EQ_COVER -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_frame.sv --top brd_formal_eq_frame
reuse: read_slang -D BRD_FORMAL_EQ_COVER -D BRD_FORMAL_EQ_COVER_REUSE -f rtl/eq/brd_eq.f formal/eq/brd_eq_formal_cfg_pkg.sv formal/eq/brd_formal_eq_frame.sv --top brd_formal_eq_frame
prep -top brd_formal_eq_frame
memory_map
opt_clean
base: chformal -assert -remove c:l_*

[files]
rtl rtl
formal formal
