# reference model self-tests, run from the repository root

BUILD ?= build
PYTHON ?= python3
MODEL_CXX ?= g++
MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra

MODEL_SOURCES := $(addprefix $(MODEL_DIR)/,transform.cpp cube.cpp coder.cpp packet.cpp scene.cpp api.cpp)
MODEL_HEADERS := $(addprefix $(MODEL_DIR)/,model.hpp lmj_model.h lmj_tables.h)

UNIT_TESTS += test-model test-psnr

.PHONY: test-model test-dwt-ref test-psnr

$(MODEL_BUILD)/test_model: $(MODEL_SOURCES) $(MODEL_DIR)/test_model.cpp $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SOURCES) $(MODEL_DIR)/test_model.cpp

$(MODEL_BUILD)/test_psnr: $(MODEL_SOURCES) $(MODEL_DIR)/test_psnr.cpp $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SOURCES) $(MODEL_DIR)/test_psnr.cpp

# fixed-point against double-precision 9/7 at 0.5 and 1 bit per sample
test-psnr: $(MODEL_BUILD)/test_psnr
	$(MODEL_BUILD)/test_psnr

test-dwt-ref:
	$(PYTHON) $(MODEL_DIR)/test_dwt_ref.py

# one summary line over both programs
test-model: $(MODEL_BUILD)/test_model
	@mkdir -p $(MODEL_BUILD)
	@$(PYTHON) $(MODEL_DIR)/test_dwt_ref.py >$(MODEL_BUILD)/dwt_ref.log 2>&1 || true
	@LMJ_MODEL_DIR=$(MODEL_DIR) LMJ_WORK_DIR=$(MODEL_BUILD) $(MODEL_BUILD)/test_model >$(MODEL_BUILD)/model.log 2>&1 || true
	@grep FAIL $(MODEL_BUILD)/dwt_ref.log $(MODEL_BUILD)/model.log || true
	@cat $(MODEL_BUILD)/dwt_ref.log $(MODEL_BUILD)/model.log | awk '/^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3; n++ } \
	  END { f += 2 - n; print p " passed, " f " failed"; exit (f != 0) }'
