# Equalizer targets, included by the Makefile. Tool commands are in
# tools/flow.mk.

EQ_TOP ?= brd_eq_top
EQ_LIST ?= rtl/eq/brd_eq.f
EQ_SDC ?= syn/brd_eq_top.sdc
EQ_DIR = $(BUILD_DIR)/eq
EQ_SYN_DIR = $(EQ_DIR)/syn

.PHONY: eq-lint eq-elab eq-synth eq-synth-report

eq-lint:
	$(call need_files,$(EQ_LIST))
	$(call lint_rtl,$(EQ_LIST),$(EQ_TOP),$(EQ_DIR)/lint)
	echo "equalizer lint clean"

eq-elab:
	$(call need_files,$(EQ_LIST))
	$(call elab_rtl,$(EQ_LIST),$(EQ_TOP),$(EQ_DIR)/elab/elab.log)
	echo "equalizer elaboration clean"

# Synthesis of the shipped build at the slow corner, and its figures
eq-synth:
	$(call need_files,$(EQ_LIST) $(EQ_SDC))
	$(call synth_run,$(EQ_TOP),$(EQ_LIST),$(EQ_SDC),$(EQ_SYN_DIR))

eq-synth-report:
	$(call synth_summary,$(EQ_SYN_DIR))
