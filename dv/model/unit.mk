# Reference model: library, unit tests and standalone runs

MODEL_DIR   := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_SRCS  := $(MODEL_DIR)/kuf_window.cpp $(MODEL_DIR)/kuf_model.cpp
MODEL_HDRS  := $(MODEL_DIR)/kuf_model.h
MODEL_CXX   ?= g++
MODEL_FLAGS := -O2 -std=c++17 -Wall -Wextra -Werror

TEST_TARGETS += test-model

.PHONY: test-model accuracy accuracy-weights accuracy-corr accuracy-corr-export accuracy-leak \
  accuracy-leak-export estimate model-run

# Threads of the weighted and correlated accuracy runs; their figures do not
# depend on them
MODEL_THREADS ?= 2

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/kuf_noise.h sw/kuf_regs.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -I$(MODEL_DIR) -Isw -o $@ $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS)

$(MODEL_BUILD)/kuf_model_run: $(MODEL_DIR)/kuf_model_run.cpp $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/kuf_noise.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -pthread -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/kuf_model_run.cpp $(MODEL_SRCS)

model-run: $(MODEL_BUILD)/kuf_model_run

test-model: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model

accuracy: $(MODEL_BUILD)/kuf_model_run
	$(MODEL_BUILD)/kuf_model_run accuracy

# 0.2% data and 2% measurement errors, every weight 2 against 0x74777477 on
# the same shots, each distance until 100 unweighted failures
accuracy-weights: $(MODEL_BUILD)/kuf_model_run
	status=0; \
	$(MODEL_BUILD)/kuf_model_run weights --distance 5 --shots 4000000 --stop-at 100 \
	  --threads $(MODEL_THREADS) || status=1; \
	$(MODEL_BUILD)/kuf_model_run weights --distance 9 --shots 40000000 --stop-at 100 \
	  --threads $(MODEL_THREADS) || status=1; \
	exit $$status

# Depolarizing data errors of 1.5% and measurement errors of 1%, decoded
# with correlation off and on, each distance until 1,000 failures without
# it; then independent X and Z flips of 1% per basis, reported with no target
CORR_RUN := $(MODEL_BUILD)/kuf_model_run corr --measurement-ppm 10000 --stop-at 1000 \
  --threads $(MODEL_THREADS)

accuracy-corr: $(MODEL_BUILD)/kuf_model_run
	status=0; \
	$(CORR_RUN) --distance 5 --shots 4000000 --data-ppm 15000 || status=1; \
	$(CORR_RUN) --distance 9 --shots 40000000 --data-ppm 15000 || status=1; \
	$(CORR_RUN) --distance 5 --shots 4000000 --noise independent --data-ppm 10000 \
	  --target 0 || status=1; \
	$(CORR_RUN) --distance 9 --shots 40000000 --noise independent --data-ppm 10000 \
	  --target 0 || status=1; \
	exit $$status

# The first shots of the depolarizing run with the model's outcomes, for the
# harness to send through the block
CORR_EXPORT_DISTANCE ?= 5
CORR_EXPORT_SHOTS    ?= 200

accuracy-corr-export: $(MODEL_BUILD)/kuf_model_run
	$(MODEL_BUILD)/kuf_model_run corr --distance $(CORR_EXPORT_DISTANCE) \
	  --shots $(CORR_EXPORT_SHOTS) --data-ppm 15000 --measurement-ppm 10000 --target 0 \
	  --min-failures 0 --export $(MODEL_BUILD)/corr_shots_d$(CORR_EXPORT_DISTANCE).txt

# Phenomenological errors of 0.5% with leakage of 0.5% on data and measure
# qubits, decoded with LEAK off and on, each distance until 100 failures with
# LEAK on
accuracy-leak: $(MODEL_BUILD)/kuf_model_run
	$(MODEL_BUILD)/kuf_model_run leak --shots 20000000 --stop-at 100 --threads $(MODEL_THREADS)

# The first shots of the distance-5 run with the model's outcomes, for the
# harness to send through the block
LEAK_EXPORT_SHOTS ?= 200

accuracy-leak-export: $(MODEL_BUILD)/kuf_model_run
	$(MODEL_BUILD)/kuf_model_run leak --distance 5 --shots $(LEAK_EXPORT_SHOTS) --target 0 \
	  --min-failures 0 --export $(MODEL_BUILD)/leak_shots_d5.txt

# The conditions of the two latency targets, then distance 17 with every
# weight 4 and every weight 7. Every run prints its figures, and the target
# fails when any of them misses a limit, as the weight-7 run does.
estimate: $(MODEL_BUILD)/kuf_model_run
	status=0; \
	$(MODEL_BUILD)/kuf_model_run estimate --distance 17 --streams 1 --rounds 2000 || status=1; \
	$(MODEL_BUILD)/kuf_model_run estimate --distance 9 --streams 4 --rounds 20000 || status=1; \
	$(MODEL_BUILD)/kuf_model_run estimate --distance 17 --streams 1 --rounds 2000 \
	  --weights 0x44444444 || status=1; \
	$(MODEL_BUILD)/kuf_model_run estimate --distance 17 --streams 1 --rounds 2000 \
	  --weights 0x77777777 || status=1; \
	exit $$status

# Release 1.0 model from git history, built beside the current one with its
# namespace renamed; nothing of it is kept in the tree
RELEASE_COMMIT := 22f9b02
RELEASE_BUILD  := $(MODEL_BUILD)/release
RELEASE_SRC    := $(RELEASE_BUILD)/src/dv/model
RELEASE_FLAGS  := $(MODEL_FLAGS) -Dkuf=kuf_release -I$(RELEASE_SRC)

.PHONY: model-compare-release

$(RELEASE_SRC)/kuf_model.h:
	rm -rf $(RELEASE_BUILD)/src
	mkdir -p $(RELEASE_BUILD)/src
	git -C $(ROOT) archive -o $(RELEASE_BUILD)/src/release.tar $(RELEASE_COMMIT) dv/model
	tar -x -C $(RELEASE_BUILD)/src -f $(RELEASE_BUILD)/src/release.tar
	test -f $@

$(RELEASE_BUILD)/%.o: $(RELEASE_SRC)/kuf_model.h
	$(MODEL_CXX) $(RELEASE_FLAGS) -c -o $@ $(RELEASE_SRC)/$*.cpp

$(RELEASE_BUILD)/release_side.o: $(MODEL_DIR)/compare_release.cpp $(RELEASE_SRC)/kuf_model.h
	$(MODEL_CXX) $(RELEASE_FLAGS) -DKUF_RELEASE_SIDE -c -o $@ $(MODEL_DIR)/compare_release.cpp

$(RELEASE_BUILD)/compare_release: $(MODEL_DIR)/compare_release.cpp $(MODEL_SRCS) $(MODEL_HDRS) \
    $(MODEL_DIR)/kuf_noise.h $(addprefix $(RELEASE_BUILD)/,release_side.o kuf_window.o kuf_model.o)
	$(MODEL_CXX) $(MODEL_FLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/compare_release.cpp $(MODEL_SRCS) \
	  $(addprefix $(RELEASE_BUILD)/,release_side.o kuf_window.o kuf_model.o)

model-compare-release: $(RELEASE_BUILD)/compare_release
	$(RELEASE_BUILD)/compare_release
