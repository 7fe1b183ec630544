# Ordering models (outside CI)

MODEL_DIR := $(BUILD)/model

.PHONY: model model-faults

model:
	@command -v rumur >/dev/null 2>&1 || { echo "model: rumur not found, install the rumur package" >&2; exit 1; }
	bash dv/murphi/run_models.sh $(MODEL_DIR) checks

model-faults:
	@command -v rumur >/dev/null 2>&1 || { echo "model: rumur not found, install the rumur package" >&2; exit 1; }
	bash dv/murphi/run_models.sh $(MODEL_DIR) faults
