# Equalizer proofs at the equalizer's formal configuration
FORMAL_PROOFS += \
  eq_loop:600 \
  eq_handshake:300 \
  eq_order:900 \
  eq_credit:900

# The .sby files of the equalizer proofs are in formal/eq
formal_sby_file = $(firstword $(wildcard $(FORMAL_SRC_DIR)/$(1).sby $(FORMAL_SRC_DIR)/det/$(1).sby \
  $(FORMAL_SRC_DIR)/eq/$(1).sby) $(FORMAL_SRC_DIR)/$(1).sby)
