# Detector targets, included by the Makefile. Tool commands are in
# tools/flow.mk.

DET_TOP ?= brd_det_top
DET_LIST ?= rtl/det/brd_det.f
DET_SDC ?= syn/brd_det_top.sdc
DET_TOP_TESTS ?= dv/tests/det_top.list
DET_UNIT_TESTS ?= dv/tests/det_units.list
# Unit benches of the detector that also run in Verilator, by file list
DET_VERILATOR_LISTS ?= dv/det/unit/engine/tb.f
DET_DIR = $(BUILD_DIR)/det

# One Verilator unit bench, chosen by TB, FLIST, SEED and PLUSARGS
DET_VUNIT_DIR = $(DET_DIR)/vunit/$(TB)-$(basename $(notdir $(FLIST)))
DET_VUNIT_LOG = $(DET_VUNIT_DIR)/runs/$(SEED)$(call plusargs_tag,$(PLUSARGS)).log

ifneq ($(filter det-vunit-build,$(MAKECMDGOALS)),)
$(call write_key,$(DET_VUNIT_DIR)/build.key,$(RAM_MODELS_LIST) $(FLIST) $(TB) $(DPI_SOURCES) $(DPI_INCLUDE))
endif

.PHONY: det-lint det-elab det-vunit-build det-vunit-run

det-lint:
	$(call need_files,$(DET_LIST) $(RAM_MODELS_LIST))
	$(call lint_rtl,$(DET_LIST) $(RAM_MODELS_LIST),$(DET_TOP),$(DET_DIR)/lint)
	echo "detector lint clean"

det-elab:
	$(call need_files,$(DET_LIST))
	$(call elab_rtl,$(DET_LIST),$(DET_TOP),$(DET_DIR)/elab/elab.log)
	echo "detector elaboration clean"

# Unit benches in Verilator, with the checkers' assertions on
$(DET_DIR)/vunit/%/build.ok: $(SIM_SOURCES) $(DET_DIR)/vunit/%/build.key
	[ -n "$(FLIST)" ] && [ -n "$(TB)" ] || { echo "TB and FLIST must be set"; exit 1; }
	rm -f $@
	mkdir -p $(@D)
	$(call need_files,$(FLIST) $(RAM_MODELS_LIST))
	printf -- '-f %s\n' $(RAM_MODELS_LIST) $(FLIST) > $(@D)/files.f
	$(call cov_compile_quick,$(@D),$(@D)/files.f,$(TB))
	touch $@

det-vunit-build: $(DET_VUNIT_DIR)/build.ok

det-vunit-run:
	[ -n "$(TB)" ] && [ -n "$(FLIST)" ] || { echo "TB and FLIST must be set"; exit 1; }
	[ -f $(DET_VUNIT_DIR)/build.ok ] || { echo "no Verilator build of $(TB), see $(DET_VUNIT_DIR)/build.log"; exit 1; }
	mkdir -p $(DET_VUNIT_DIR)/runs
	$(call cov_execute,$(DET_VUNIT_DIR),$(TB),$(SEED),+seed=$(SEED) $(PLUSARGS),$(DET_VUNIT_LOG)); \
	  rc=$$?; $(call judge_log,$(DET_VUNIT_LOG),$$rc,$(COV_ERROR_PATTERN),$(strip Verilator $(TB) $(SEED) $(PLUSARGS)))
