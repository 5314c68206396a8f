[tasks]
check
cover

[options]
check: mode prove
cover: mode cover
cover: depth 20

[engines]
check: abc pdr
cover: smtbmc yices

[script]
read_slang -D BRD_FORMAL_DET_WINDOWS -f rtl/det/brd_det.f formal/det/brd_det_formal_cfg_pkg.sv formal/det/brd_formal_det_source.sv formal/det/brd_formal_det_in.sv --top brd_formal_det_in
prep -top brd_formal_det_in

[files]
rtl rtl
formal formal
