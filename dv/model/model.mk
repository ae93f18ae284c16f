MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_ROOT := $(abspath $(MODEL_DIR)/../..)
MODEL_BUILD ?= $(MODEL_ROOT)/build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Werror

MODEL_SRCS := $(MODEL_DIR)/eul_calc.cpp $(MODEL_DIR)/eul_model.cpp
MODEL_HDRS := $(MODEL_DIR)/eul_model.h
MODEL_LIB := $(MODEL_BUILD)/libeul_model.a
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_TEST := $(MODEL_BUILD)/test_model

.PHONY: test-model model-lib

model-lib: $(MODEL_LIB)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_TEST): $(MODEL_DIR)/test_model.cpp $(MODEL_LIB) $(MODEL_HDRS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) $< $(MODEL_LIB) -o $@

test-model: $(MODEL_TEST)
	$(MODEL_TEST)

.PHONY: mutants-model
mutants-model:
	$(MODEL_DIR)/mutants.sh $(MODEL_BUILD)/mutants
