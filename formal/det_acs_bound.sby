[tasks]
select_forward select
select_backward select
base_forward base
base_backward base
forward_0 forward check
forward_1 forward check
forward_2 forward check
forward_3 forward check
forward_4 forward check
forward_5 forward check
forward_6 forward check
forward_7 forward check
forward_8 forward check
forward_9 forward check
forward_10 forward check
forward_11 forward check
forward_12 forward check
forward_13 forward check
forward_14 forward check
forward_15 forward check
backward_0 backward check
backward_1 backward check
backward_2 backward check
backward_3 backward check
backward_4 backward check
backward_5 backward check
backward_6 backward check
backward_7 backward check
backward_8 backward check
backward_9 backward check
backward_10 backward check
backward_11 backward check
backward_12 backward check
backward_13 backward check
backward_14 backward check
backward_15 backward check
cover_forward cover
cover_backward cover

[options]
select: mode prove
select: depth 3
base: mode bmc
base: depth 6
check: mode prove
check: depth 1
cover: mode cover
cover: depth 8

[engines]
select: smtbmc yices
base: smtbmc bitwuzla
check: smtbmc bitwuzla
cover: smtbmc yices

[script]
select_forward: read_slang -D BRD_FORMAL_DET_ACS_SELECT rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
select_backward: read_slang -D BRD_FORMAL_DET_ACS_SELECT -G BACKWARD=1 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
base_forward: read_slang -D BRD_FORMAL_DET_ACS_ALL rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
base_backward: read_slang -D BRD_FORMAL_DET_ACS_ALL -G BACKWARD=1 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_0: read_slang -G BACKWARD=0 -G STATE=0 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_1: read_slang -G BACKWARD=0 -G STATE=1 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_2: read_slang -G BACKWARD=0 -G STATE=2 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_3: read_slang -G BACKWARD=0 -G STATE=3 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_4: read_slang -G BACKWARD=0 -G STATE=4 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_5: read_slang -G BACKWARD=0 -G STATE=5 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_6: read_slang -G BACKWARD=0 -G STATE=6 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_7: read_slang -G BACKWARD=0 -G STATE=7 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_8: read_slang -G BACKWARD=0 -G STATE=8 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_9: read_slang -G BACKWARD=0 -G STATE=9 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_10: read_slang -G BACKWARD=0 -G STATE=10 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_11: read_slang -G BACKWARD=0 -G STATE=11 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_12: read_slang -G BACKWARD=0 -G STATE=12 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_13: read_slang -G BACKWARD=0 -G STATE=13 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_14: read_slang -G BACKWARD=0 -G STATE=14 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
forward_15: read_slang -G BACKWARD=0 -G STATE=15 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_0: read_slang -G BACKWARD=1 -G STATE=0 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_1: read_slang -G BACKWARD=1 -G STATE=1 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_2: read_slang -G BACKWARD=1 -G STATE=2 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_3: read_slang -G BACKWARD=1 -G STATE=3 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_4: read_slang -G BACKWARD=1 -G STATE=4 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_5: read_slang -G BACKWARD=1 -G STATE=5 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_6: read_slang -G BACKWARD=1 -G STATE=6 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_7: read_slang -G BACKWARD=1 -G STATE=7 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_8: read_slang -G BACKWARD=1 -G STATE=8 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_9: read_slang -G BACKWARD=1 -G STATE=9 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_10: read_slang -G BACKWARD=1 -G STATE=10 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_11: read_slang -G BACKWARD=1 -G STATE=11 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_12: read_slang -G BACKWARD=1 -G STATE=12 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_13: read_slang -G BACKWARD=1 -G STATE=13 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_14: read_slang -G BACKWARD=1 -G STATE=14 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
backward_15: read_slang -G BACKWARD=1 -G STATE=15 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
cover_forward: read_slang -D BRD_FORMAL_DET_ACS_COVER rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
cover_backward: read_slang -D BRD_FORMAL_DET_ACS_COVER -G BACKWARD=1 rtl/det/brd_det_pkg.sv rtl/det/brd_det_acs.sv formal/brd_formal_det_acs.sv --top brd_formal_det_acs
prep -top brd_formal_det_acs

[files]
rtl/det/brd_det_pkg.sv rtl/det/brd_det_pkg.sv
rtl/det/brd_det_acs.sv rtl/det/brd_det_acs.sv
formal/brd_formal_det_acs.sv formal/brd_formal_det_acs.sv
