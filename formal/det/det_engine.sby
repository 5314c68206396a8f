[tasks]
check
cover

[options]
check: mode bmc
check: depth 64
cover: mode cover
cover: depth 64
cover: skip 30

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
read_slang -f rtl/det/brd_det.f formal/det/brd_det_formal_cfg_pkg.sv formal/det/brd_formal_det_engine.sv --top brd_formal_det_engine
prep -top brd_formal_det_engine

[files]
rtl rtl
formal formal
