# ============================================================================
# Makefile : sequencer model library and its directed test
# ============================================================================
SEQ_MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DECODER_MODEL   := $(abspath $(SEQ_MODEL_DIR)/../../model)
SEQ_MODEL_BUILD ?= $(abspath $(SEQ_MODEL_DIR)/../../../build/seqmodel)
SEQ_MODEL_CXX   ?= g++
# The directed test runs in well under a second, so the compile time
# decides. -O1 is the least that keeps the warnings that need data-flow
# analysis, such as a maybe-uninitialized variable.
SEQ_MODEL_FLAGS ?= -std=c++17 -O1 -Wall -Wextra

SEQ_MODEL_OBJS  := $(SEQ_MODEL_BUILD)/cq_seq_model.o $(SEQ_MODEL_BUILD)/cq_geometry.o
SEQ_MODEL_LIB   := $(SEQ_MODEL_BUILD)/libcqseqmodel.a
SEQ_MODEL_TEST  := $(SEQ_MODEL_BUILD)/cq_seq_model_test

.PHONY: model model-test model-clean

model: $(SEQ_MODEL_LIB)

$(SEQ_MODEL_BUILD)/cq_seq_model.o: $(SEQ_MODEL_DIR)/cq_seq_model.cpp $(SEQ_MODEL_DIR)/cq_seq_model.h $(DECODER_MODEL)/cq_model.h
	@mkdir -p $(SEQ_MODEL_BUILD)
	$(SEQ_MODEL_CXX) $(SEQ_MODEL_FLAGS) -I$(DECODER_MODEL) -c $< -o $@

# Only the geometry of the decoder model is used
$(SEQ_MODEL_BUILD)/cq_geometry.o: $(DECODER_MODEL)/cq_geometry.cpp $(DECODER_MODEL)/cq_model.h
	@mkdir -p $(SEQ_MODEL_BUILD)
	$(SEQ_MODEL_CXX) $(SEQ_MODEL_FLAGS) -c $< -o $@

$(SEQ_MODEL_LIB): $(SEQ_MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(SEQ_MODEL_BUILD)/cq_seq_model_test.o: $(SEQ_MODEL_DIR)/cq_seq_model_test.cpp $(SEQ_MODEL_DIR)/cq_seq_model.h
	@mkdir -p $(SEQ_MODEL_BUILD)
	$(SEQ_MODEL_CXX) $(SEQ_MODEL_FLAGS) -I$(DECODER_MODEL) -c $< -o $@

$(SEQ_MODEL_TEST): $(SEQ_MODEL_BUILD)/cq_seq_model_test.o $(SEQ_MODEL_LIB)
	$(SEQ_MODEL_CXX) $(SEQ_MODEL_FLAGS) $^ -o $@

model-test: $(SEQ_MODEL_TEST)
	$(SEQ_MODEL_TEST)

model-clean:
	rm -rf $(SEQ_MODEL_BUILD)
