# Reference model: library, unit tests and standalone runs

MODEL_DIR   := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_SRCS  := $(MODEL_DIR)/kuf_window.cpp $(MODEL_DIR)/kuf_model.cpp
MODEL_HDRS  := $(MODEL_DIR)/kuf_model.h
MODEL_CXX   ?= g++
MODEL_FLAGS := -O2 -std=c++17 -Wall -Wextra -Werror

TEST_TARGETS += test-model

.PHONY: test-model accuracy estimate model-run

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS)

$(MODEL_BUILD)/kuf_model_run: $(MODEL_DIR)/kuf_model_run.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/kuf_model_run.cpp $(MODEL_SRCS)

model-run: $(MODEL_BUILD)/kuf_model_run

test-model: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model

accuracy: $(MODEL_BUILD)/kuf_model_run
	$(MODEL_BUILD)/kuf_model_run accuracy

estimate: $(MODEL_BUILD)/kuf_model_run
	$(MODEL_BUILD)/kuf_model_run estimate --distance 17 --streams 1 --rounds 2000
	$(MODEL_BUILD)/kuf_model_run estimate --distance 9 --streams 4 --rounds 20000
