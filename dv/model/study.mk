# Study driver of the reference model, for the word-length and error-rate runs.
# Paths are relative to the repository root, so the fragment works included
# from the top-level Makefile or on its own with make -f dv/model/study.mk.

STUDY_MODEL_DIR ?= dv/model
STUDY_BUILD_DIR ?= $(or $(BUILD_DIR),build)/study
STUDY_CC ?= gcc
STUDY_CFLAGS ?= -std=c11 -O3 -Wall -Wextra -Wpedantic
STUDY_LDLIBS ?= -lm -lpthread

# Channel code needs exact rounding, as in the model's own build
STUDY_ALL_CFLAGS = $(STUDY_CFLAGS) -ffp-contract=off -I$(STUDY_MODEL_DIR)/include

# The DPI entry points are left out, the driver calls the library directly
STUDY_SOURCES := $(filter-out $(STUDY_MODEL_DIR)/src/brd_dpi%,$(sort $(wildcard $(STUDY_MODEL_DIR)/src/*.c)))
STUDY_HEADERS := $(sort $(wildcard $(STUDY_MODEL_DIR)/include/*.h))
STUDY_OBJECTS := $(patsubst $(STUDY_MODEL_DIR)/src/%.c,$(STUDY_BUILD_DIR)/obj/%.o,$(STUDY_SOURCES))
STUDY_DRIVER := $(STUDY_BUILD_DIR)/brd_study
STUDY_DET_DRIVER := $(STUDY_BUILD_DIR)/brd_det_study

.PHONY: study-driver study-det-driver

study-driver: $(STUDY_DRIVER)

study-det-driver: $(STUDY_DET_DRIVER)

$(STUDY_BUILD_DIR)/obj/%.o: $(STUDY_MODEL_DIR)/src/%.c $(STUDY_HEADERS)
	mkdir -p $(@D)
	$(STUDY_CC) $(STUDY_ALL_CFLAGS) -c $< -o $@

$(STUDY_DRIVER): $(STUDY_MODEL_DIR)/study.c $(STUDY_OBJECTS) $(STUDY_HEADERS)
	mkdir -p $(@D)
	$(STUDY_CC) $(STUDY_ALL_CFLAGS) $(STUDY_MODEL_DIR)/study.c $(STUDY_OBJECTS) -o $@ $(STUDY_LDLIBS)

$(STUDY_DET_DRIVER): $(STUDY_MODEL_DIR)/det_study.c $(STUDY_OBJECTS) $(STUDY_HEADERS)
	mkdir -p $(@D)
	$(STUDY_CC) $(STUDY_ALL_CFLAGS) $(STUDY_MODEL_DIR)/det_study.c $(STUDY_OBJECTS) -o $@ $(STUDY_LDLIBS)

# Equalizer study driver
STUDY_EQ_DRIVER := $(STUDY_BUILD_DIR)/brd_eq_study

.PHONY: study-eq-driver

study-eq-driver: $(STUDY_EQ_DRIVER)

$(STUDY_EQ_DRIVER): $(STUDY_MODEL_DIR)/eq_study.c $(STUDY_OBJECTS) $(STUDY_HEADERS)
	mkdir -p $(@D)
	$(STUDY_CC) $(STUDY_ALL_CFLAGS) $(STUDY_MODEL_DIR)/eq_study.c $(STUDY_OBJECTS) -o $@ $(STUDY_LDLIBS)
