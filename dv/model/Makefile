# ============================================================================
# Makefile : reference model library and model test program
# ============================================================================
MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD       ?= $(abspath $(MODEL_DIR)/../../build/model)
MODEL_CXX   ?= g++
MODEL_FLAGS ?= -std=c++17 -O2 -Wall -Wextra

MODEL_SRCS  := cq_geometry.cpp cq_window.cpp cq_stream.cpp
MODEL_OBJS  := $(addprefix $(BUILD)/,$(MODEL_SRCS:.cpp=.o))
MODEL_LIB   := $(BUILD)/libcqmodel.a
MODEL_TEST  := $(BUILD)/cq_model_test
CASE_SEARCH := $(BUILD)/cq_case_search
CASES_DIR   := $(MODEL_DIR)/../tests/cases

.PHONY: model model-test model-selftest model-invariants model-lowweight model-weights model-budget model-accuracy \
        model-case-search model-clean

model: $(MODEL_LIB) $(MODEL_TEST)

$(BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_DIR)/cq_model.h
	@mkdir -p $(BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_TEST): $(BUILD)/cq_model_test.o $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_FLAGS) $^ -o $@

$(CASE_SEARCH): $(BUILD)/cq_case_search.o $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_FLAGS) $^ -o $@

# Model tests
model-selftest: $(MODEL_TEST)
	$(MODEL_TEST) selftest

model-invariants: $(MODEL_TEST)
	$(MODEL_TEST) invariants

model-lowweight: $(MODEL_TEST)
	$(MODEL_TEST) lowweight

model-weights: $(MODEL_TEST)
	$(MODEL_TEST) weights

model-budget: $(MODEL_TEST)
	$(MODEL_TEST) budget

model-accuracy: $(MODEL_TEST)
	$(MODEL_TEST) accuracy

model-test: model-selftest model-invariants model-lowweight model-weights model-budget model-accuracy

# Generated case files, written into dv/tests/cases
model-case-search: $(CASE_SEARCH)
	$(CASE_SEARCH) seam_overflow 1 > $(BUILD)/seam_overflow_d5.case
	cp $(BUILD)/seam_overflow_d5.case $(CASES_DIR)/seam_overflow_d5.case

model-clean:
	rm -f $(MODEL_OBJS) $(BUILD)/cq_model_test.o $(BUILD)/cq_case_search.o $(MODEL_LIB) $(MODEL_TEST) $(CASE_SEARCH)
