# =============================================================================
# unit.mk : self-test of the reference model
# =============================================================================

MODEL_UNIT_DIR := $(UNIT_OUT)/model
MODEL_SOURCES  := dv/model/wry_model.cpp dv/model/wry_model_core.cpp
MODEL_HEADERS  := dv/model/wry_model.h

.PHONY: unit-model

unit-model: $(MODEL_SOURCES) $(MODEL_HEADERS) dv/unit/model/model_test.cpp
	@mkdir -p $(MODEL_UNIT_DIR)
	g++ -std=c++17 -O2 -Wall -Wextra -Werror -Idv/model $(MODEL_SOURCES) \
	  dv/unit/model/model_test.cpp -o $(MODEL_UNIT_DIR)/model_test
	$(MODEL_UNIT_DIR)/model_test

UNIT_TESTS += unit-model
