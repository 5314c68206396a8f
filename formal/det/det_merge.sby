[tasks]
check
cover

[options]
check: mode prove
check: depth 8
cover: mode cover
cover: depth 20

[engines]
check: smtbmc yices
cover: smtbmc yices

[script]
read_slang -f rtl/det/brd_det.f formal/det/brd_det_formal_cfg_pkg.sv formal/det/brd_formal_det_merge.sv --top brd_formal_det_merge
prep -top brd_formal_det_merge

[files]
rtl rtl
formal formal
