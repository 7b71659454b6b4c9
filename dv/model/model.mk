MODEL_BUILD ?= build/model

.PHONY: model
model:
	dv/model/run_models.sh $(MODEL_BUILD)
