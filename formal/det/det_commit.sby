[tasks]
check
cover

[options]
check: mode bmc
check: depth 100
cover: mode cover
cover: depth 100

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
read_slang -D BRD_FORMAL_DET_COMMIT -f rtl/det/brd_det.f formal/det/brd_det_formal_cfg_pkg.sv formal/det/brd_formal_det_apb.sv formal/det/brd_formal_det_source.sv formal/det/brd_formal_det_top.sv --top brd_formal_det_top
prep -top brd_formal_det_top

[files]
rtl rtl
formal formal
