[tasks]
check
cover

[options]
check: mode bmc
check: depth 14
cover: mode cover
cover: depth 14

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
read_slang -D BRD_FORMAL_DET_STREAM -f rtl/det/brd_det.f formal/det/brd_det_formal_cfg_pkg.sv formal/det/brd_formal_det_apb.sv formal/det/brd_formal_det_source.sv formal/det/brd_formal_det_top.sv --top brd_formal_det_top --blackboxed-module brd_det_engine
hierarchy -top brd_formal_det_top
cutpoint -blackbox
prep -top brd_formal_det_top

[files]
rtl rtl
formal formal
