[tasks]
count
winner
cover

[options]
count: mode prove
winner: mode prove
cover: mode cover
cover: depth 4

[engines]
count: abc pdr
winner: abc pdr
cover: smtbmc yices

[script]
count: read_slang -D BRD_FORMAL_VNU_RANK -D BRD_FORMAL_VNU_COUNT -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
winner: read_slang -D BRD_FORMAL_VNU_RANK -D BRD_FORMAL_VNU_WINNER -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
cover: read_slang -D BRD_FORMAL_VNU_RANK -D BRD_FORMAL_VNU_WINNER -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
prep -top brd_formal_vnu_sort

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv
