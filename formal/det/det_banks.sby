[tasks]
check
cover

[options]
check: mode prove
check: depth 12
cover: mode cover
cover: depth 20

[engines]
check: smtbmc yices
cover: smtbmc yices

[script]
read_slang -f rtl/det/brd_det.f formal/det/brd_det_formal_cfg_pkg.sv formal/det/brd_formal_det_apb.sv formal/det/brd_formal_det_banks.sv --top brd_formal_det_banks
prep -top brd_formal_det_banks

[files]
rtl rtl
formal formal
