# Macros of the arrays in the storage table, and the read timing of the macro models

BUILD ?= build

UNIT_TESTS += test-macros

.PHONY: test-macros

test-macros:
	$(PYTHON) dv/unit/macros/check_macros.py --build $(BUILD)/macros
