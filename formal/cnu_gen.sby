[tasks]
stage
output
cover

[options]
stage: mode prove
stage: depth 3
output: mode prove
output: depth 1
cover: mode cover
cover: depth 5

[engines]
smtbmc yices

[script]
stage: read_slang -D BRD_FORMAL_CNU_STAGE -f formal/formal.f formal/brd_formal_cnu_gen.sv --top brd_formal_cnu_gen
output: read_slang -f formal/formal.f formal/brd_formal_cnu_gen.sv --top brd_formal_cnu_gen
cover: read_slang -f formal/formal.f formal/brd_formal_cnu_gen.sv --top brd_formal_cnu_gen
prep -top brd_formal_cnu_gen

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv
