# Error-rate and word-length studies of the equalizer, outside CI

.PHONY: eq-fer eq-wordlength

eq-fer:
	nice python3 scripts/eq_fer.py --build-dir $(BUILD_DIR)/study

eq-wordlength:
	nice python3 scripts/eq_wordlength.py --build-dir $(BUILD_DIR)/study
