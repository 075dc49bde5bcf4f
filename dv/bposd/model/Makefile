# ============================================================================
# Makefile : BP+OSD reference model and its tests
# ============================================================================
BP_MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BP_MODEL_BUILD ?= $(abspath $(BP_MODEL_DIR)/../../../build/bpmodel)
BP_MODEL_CXX   ?= g++
BP_MODEL_FLAGS ?= -std=c++17 -O2 -Wall -Wextra -pthread
BP_LOGICALS    ?= $(abspath $(BP_MODEL_DIR)/../../../rtl/cq_bp_logicals.vh)

BP_MODEL_SRCS  := cq_bp_code.cpp cq_bp_window.cpp cq_bp_stream.cpp
BP_MODEL_OBJS  := $(addprefix $(BP_MODEL_BUILD)/,$(BP_MODEL_SRCS:.cpp=.o))
BP_MODEL_LIB   := $(BP_MODEL_BUILD)/libcqbpmodel.a
BP_MODEL_TEST  := $(BP_MODEL_BUILD)/cq_bp_model_test

# Accuracy run limits, experiments and seconds per build
ACCURACY_CAP     ?= 2000000
ACCURACY_SECONDS ?= 3600

.PHONY: model test accuracy accuracy-code1 osd-limits clean

model: $(BP_MODEL_LIB) $(BP_MODEL_TEST)

$(BP_MODEL_BUILD)/%.o: $(BP_MODEL_DIR)/%.cpp $(BP_MODEL_DIR)/cq_bp_model.h
	@mkdir -p $(BP_MODEL_BUILD)
	$(BP_MODEL_CXX) $(BP_MODEL_FLAGS) -c $< -o $@

$(BP_MODEL_LIB): $(BP_MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(BP_MODEL_TEST): $(BP_MODEL_BUILD)/cq_bp_model_test.o $(BP_MODEL_LIB)
	$(BP_MODEL_CXX) $(BP_MODEL_FLAGS) $^ -o $@

# Model tests
test: $(BP_MODEL_TEST)
	CQ_BP_LOGICALS=$(BP_LOGICALS) $(BP_MODEL_TEST) test

# Long runs, outside CI
accuracy: $(BP_MODEL_TEST)
	$(BP_MODEL_TEST) accuracy 0 $(ACCURACY_CAP) $(ACCURACY_SECONDS)

accuracy-code1: $(BP_MODEL_TEST)
	$(BP_MODEL_TEST) accuracy 1 $(ACCURACY_CAP) $(ACCURACY_SECONDS)

osd-limits: $(BP_MODEL_TEST)
	$(BP_MODEL_TEST) osd-limits 30000

clean:
	rm -rf $(BP_MODEL_BUILD)
