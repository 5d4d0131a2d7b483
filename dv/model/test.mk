# reference model self-tests, run from the repository root

MODEL_CXX ?= g++
MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra

MODEL_SOURCES := $(addprefix $(MODEL_DIR)/,transform.cpp cube.cpp coder.cpp packet.cpp scene.cpp api.cpp)
MODEL_HEADERS := $(addprefix $(MODEL_DIR)/,model.hpp lmj_model.h lmj_tables.h)

UNIT_TESTS += test-model

.PHONY: test-model test-model-build test-model-cpp test-model-dpi test-dwt-ref test-psnr

MODEL_OBJECTS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SOURCES) $(MODEL_DIR)/test_model.cpp)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c -o $@ $<

$(MODEL_BUILD)/test_model: $(MODEL_OBJECTS)
	$(MODEL_CXX) -o $@ $^

test-model-build: $(MODEL_BUILD)/test_model

$(MODEL_BUILD)/test_psnr: $(MODEL_SOURCES) $(MODEL_DIR)/test_psnr.cpp $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SOURCES) $(MODEL_DIR)/test_psnr.cpp

# fixed-point against double-precision 9/7 at 0.5 and 1 bit per sample, every scene
# judged alone
UNIT_TESTS += test-psnr

test-psnr: $(MODEL_BUILD)/test_psnr
	$(call run_check,psnr,$(MODEL_BUILD)/test_psnr)

test-dwt-ref:
	$(call run_check,model-dwt-ref,$(PYTHON) $(MODEL_DIR)/test_dwt_ref.py)

test-model-cpp: $(MODEL_BUILD)/test_model
	$(call run_check,model,env LMJ_MODEL_DIR=$(MODEL_DIR) LMJ_WORK_DIR=$(MODEL_BUILD) $<)

# the top-level testbench's C++ side on its own, with the model; svdpi.h comes from the simulator
MODEL_DPI_INCLUDE = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
MODEL_DPI_SOURCES := $(MODEL_SOURCES) $(MODEL_DIR)/test_dpi.cpp dv/top/tb_top_dpi.cpp

$(MODEL_BUILD)/test_dpi: $(MODEL_DPI_SOURCES) $(MODEL_HEADERS) include/lmj_regs.h
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DPI_INCLUDE) -o $@ $(MODEL_DPI_SOURCES)

test-model-dpi: $(MODEL_BUILD)/test_dpi
	$(call run_check,model-dpi,$<)

test-model: test-dwt-ref test-model-cpp test-model-dpi
