# Reference model

MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_SRCS := $(MODEL_DIR)/czf_code.cc $(MODEL_DIR)/czf_decoder.cc $(MODEL_DIR)/czf_framer.cc $(MODEL_DIR)/czf_line.cc
MODEL_HDRS := $(MODEL_DIR)/czf_model.h $(wildcard $(MODEL_DIR)/czf_default_code.h)
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR)
MODEL_LIB := $(MODEL_BUILD)/libczf_model.a

MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cc,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cc $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/model_selftest: $(MODEL_DIR)/model_selftest.cc $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

$(MODEL_BUILD)/accuracy: $(MODEL_DIR)/accuracy.cc $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -pthread $< $(MODEL_LIB) -o $@

.PHONY: test-model accuracy
test-model: $(MODEL_BUILD)/model_selftest
	$(MODEL_BUILD)/model_selftest

accuracy: $(MODEL_BUILD)/accuracy
	$(MODEL_BUILD)/accuracy --doc doc/accuracy.rst

# Late-corrected default codewords for the top-level rate targets
LATE_CASES := dv/tests/cases/late_corrected_default.txt
LATE_EBN0 ?= 3.0

$(MODEL_BUILD)/late_cases: $(MODEL_DIR)/late_cases.cc $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

.PHONY: late-cases
late-cases: $(MODEL_BUILD)/late_cases
	$(MODEL_BUILD)/late_cases --ebn0=$(LATE_EBN0) --out=$(LATE_CASES)
