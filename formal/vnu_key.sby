[tasks]
base
order prove
slot0 prove
slot1 prove
slot2 prove
slot3 prove
cover

[options]
base: mode bmc
base: depth 2
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 4

[engines]
smtbmc yices

[script]
base: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_KEY_ORDER -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
order: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_KEY_ORDER -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
slot0: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_TAKEN -D BRD_FORMAL_VNU_SLOT=0 -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
slot1: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_TAKEN -D BRD_FORMAL_VNU_SLOT=1 -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
slot2: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_TAKEN -D BRD_FORMAL_VNU_SLOT=2 -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
slot3: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_TAKEN -D BRD_FORMAL_VNU_SLOT=3 -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
cover: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_KEY_ORDER -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
# The rank adders are left to the vnu_rank lemmas
cutpoint brd_formal_vnu_sort/w:u_sort.rank
prep -top brd_formal_vnu_sort

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv
