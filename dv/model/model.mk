# Reference model self-tests and event files

BUILD ?= build
MODEL_DIR := dv/model
MODEL_PY := PYTHONPATH=$(MODEL_DIR) python3

TESTS += model_selftest

.PHONY: test-model_selftest model-cases

test-model_selftest:
	$(MODEL_PY) -m tkmodel.selftest

# Write every case's event files
model-cases:
	$(MODEL_PY) -m tkmodel.gen --case all --out $(BUILD)/model

$(BUILD)/model/%.stim $(BUILD)/model/%.exp: $(wildcard $(MODEL_DIR)/tkmodel/*.py) $(wildcard dv/tests/cases/*.py)
	$(MODEL_PY) -m tkmodel.gen --case $* --out $(BUILD)/model
