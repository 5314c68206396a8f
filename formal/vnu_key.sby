[tasks]
order
slot0
slot1
slot2
slot3

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
order: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_KEY_ORDER -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
slot0: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_TAKEN -D BRD_FORMAL_VNU_SLOT=0 -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
slot1: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_TAKEN -D BRD_FORMAL_VNU_SLOT=1 -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
slot2: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_TAKEN -D BRD_FORMAL_VNU_SLOT=2 -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
slot3: read_slang -D BRD_FORMAL_VNU_KEY -D BRD_FORMAL_VNU_TAKEN -D BRD_FORMAL_VNU_SLOT=3 -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
# The rank adders are left to the vnu_rank lemmas
cutpoint brd_formal_vnu_sort/w:u_sort.rank
prep -top brd_formal_vnu_sort

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv
