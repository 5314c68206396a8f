[tasks]
base
check
cover

[options]
base: mode bmc
base: depth 16
check: mode prove
check: depth 14
cover: mode cover
cover: depth 45

[engines]
base: smtbmc yices
check: smtbmc yices
cover: smtbmc yices

[script]
read_slang -f formal/formal.f formal/brd_formal_decoder_model.sv formal/brd_formal_term_handshake.sv formal/brd_formal_term_order.sv --top brd_formal_term_order
prep -top brd_formal_term_order
cutpoint w:u_term.select_count w:u_term.work_count
base: chformal -assert -remove c:*lemma*

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv
