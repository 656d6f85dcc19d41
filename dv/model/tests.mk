MODEL_DIR   := $(CEL_ROOT)/dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_SRCS  := $(MODEL_DIR)/cel_model.cpp
MODEL_HDRS  := $(MODEL_DIR)/cel_model.h
CEL_CASES   := $(CEL_ROOT)/tests/cases
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror -DCEL_CASES_DIR='"$(CEL_CASES)"'

$(MODEL_BUILD)/model_selftest: $(MODEL_DIR)/model_selftest.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_DIR)/model_selftest.cpp $(MODEL_SRCS) -lcrypto

$(MODEL_BUILD)/cel_model: $(MODEL_DIR)/cel_model_cli.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_DIR)/cel_model_cli.cpp $(MODEL_SRCS) -lcrypto

TESTS += model_selftest model_cli
.PHONY: test-model_selftest test-model_cli
test-model_selftest: $(MODEL_BUILD)/model_selftest
	$(MODEL_BUILD)/model_selftest

# vectors written by the command-line tool must verify in the model
test-model_cli: $(MODEL_BUILD)/cel_model
	$(MODEL_BUILD)/cel_model vector tiny-g-f128 3 > $(MODEL_BUILD)/vector.txt
	$(MODEL_BUILD)/cel_model check tiny-g-f128 < $(MODEL_BUILD)/vector.txt
