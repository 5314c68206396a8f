# Reference model: library, DPI object, driver and self-tests

BUILD ?= ../../build/model
CFG_DIR ?= ../cfg
CC = gcc
AR ?= ar
CFLAGS ?= -std=c11 -O2 -Wall -Wextra -Wpedantic
override CFLAGS += -fPIC -ffp-contract=off -Iinclude
LDLIBS = -lm -lpthread

SOURCES := $(wildcard src/*.c)
HEADERS := $(wildcard include/*.h)
OBJECTS := $(SOURCES:src/%.c=$(BUILD)/%.o)

.PHONY: all check clean

all: $(BUILD)/brd_model $(BUILD)/brd_selftest $(BUILD)/brd_det_model $(BUILD)/brd_det_selftest \
  $(BUILD)/libbrd_model.a $(BUILD)/libbrd_model.so

check: $(BUILD)/brd_selftest $(BUILD)/brd_det_selftest
	$(BUILD)/brd_selftest $(CFG_DIR)
	$(BUILD)/brd_det_selftest

$(BUILD):
	mkdir -p $@

$(BUILD)/%.o: src/%.c $(HEADERS) | $(BUILD)
	$(CC) $(CFLAGS) -c $< -o $@

$(BUILD)/libbrd_model.a: $(OBJECTS)
	rm -f $@
	$(AR) rcs $@ $^

$(BUILD)/libbrd_model.so: $(OBJECTS)
	$(CC) -shared -o $@ $^ $(LDLIBS)

$(BUILD)/brd_model: main.c $(BUILD)/libbrd_model.a $(HEADERS)
	$(CC) $(CFLAGS) main.c $(BUILD)/libbrd_model.a -o $@ $(LDLIBS)

$(BUILD)/brd_selftest: selftest.c $(BUILD)/libbrd_model.a $(HEADERS)
	$(CC) $(CFLAGS) selftest.c $(BUILD)/libbrd_model.a -o $@ $(LDLIBS)

$(BUILD)/brd_det_model: det_main.c $(BUILD)/libbrd_model.a $(HEADERS)
	$(CC) $(CFLAGS) det_main.c $(BUILD)/libbrd_model.a -o $@ $(LDLIBS)

$(BUILD)/brd_det_selftest: det_selftest.c $(BUILD)/libbrd_model.a $(HEADERS)
	$(CC) $(CFLAGS) det_selftest.c $(BUILD)/libbrd_model.a -o $@ $(LDLIBS)

clean:
	rm -rf $(BUILD)

# Equalizer model
.PHONY: eq-check

all: $(BUILD)/brd_eq_model $(BUILD)/brd_eq_selftest

check: eq-check

eq-check: $(BUILD)/brd_eq_selftest
	$(BUILD)/brd_eq_selftest

$(BUILD)/brd_eq_model: eq_main.c $(BUILD)/libbrd_model.a $(HEADERS)
	$(CC) $(CFLAGS) eq_main.c $(BUILD)/libbrd_model.a -o $@ $(LDLIBS)

$(BUILD)/brd_eq_selftest: eq_selftest.c $(BUILD)/libbrd_model.a $(HEADERS)
	$(CC) $(CFLAGS) eq_selftest.c $(BUILD)/libbrd_model.a -o $@ $(LDLIBS)

# Lock of the default registers over channel reads, outside CI
EQ_LOCK_ARGS ?= --reads 1000 --snr 13.7

.PHONY: eq-lock

eq-lock: $(BUILD)/brd_eq_model
	$(BUILD)/brd_eq_model $(EQ_LOCK_ARGS)
	$(BUILD)/brd_eq_model $(EQ_LOCK_ARGS) --freq 0.9375 --offset 0 --offset 0.2
	$(BUILD)/brd_eq_model $(EQ_LOCK_ARGS) --freq 1.0625 --offset 0 --offset -0.2
