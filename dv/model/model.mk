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
