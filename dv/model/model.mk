# ============================================================================
# model.mk : reference model, self-test and algebra cross-checks
# ============================================================================

MODEL_DIR     := dv/model
MODEL_BUILD   := build/model
MODEL_CASES   := dv/tests/cases
MODEL_CXX     ?= g++
MODEL_FLAGS   := -std=c++17 -O2 -Wall -Wextra -Werror
MODEL_PYTHON  ?= python3
MODEL_HEADERS := $(MODEL_DIR)/pen_model.h $(MODEL_DIR)/pen_model_int.h
MODEL_SRCS    := $(MODEL_DIR)/pen_model_base.cpp \
                 $(MODEL_DIR)/pen_model_struct.cpp \
                 $(MODEL_DIR)/pen_model_dense.cpp \
                 $(MODEL_DIR)/pen_model_check.cpp \
                 $(MODEL_DIR)/pen_model_harq.cpp \
                 $(MODEL_DIR)/pen_model.cpp
MODEL_OBJS    := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_LIB     := $(MODEL_BUILD)/libpen_model.a
MODEL_CER_TRIALS ?= 300

.PHONY: test-model model-lib model-cer model-cases

model-lib: $(MODEL_LIB)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -I$(MODEL_DIR) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/pen_model_test: $(MODEL_BUILD)/pen_model_test.o $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_FLAGS) $^ -o $@

$(MODEL_BUILD)/pen_model_harq_test: $(MODEL_BUILD)/pen_model_harq_test.o $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_FLAGS) $^ -o $@

$(MODEL_BUILD)/pen_model_cer: $(MODEL_BUILD)/pen_model_cer.o $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_FLAGS) $^ -o $@

# Committed case files must match their generator
model-cases:
	@rm -rf $(MODEL_BUILD)/cases
	$(MODEL_PYTHON) dv/gen/gen_codes.py --out $(MODEL_BUILD)/cases
	diff -r $(MODEL_CASES) $(MODEL_BUILD)/cases

test-model: $(MODEL_BUILD)/pen_model_test $(MODEL_BUILD)/pen_model_harq_test model-cases
	@set -o pipefail; \
	{ $(MODEL_BUILD)/pen_model_test $(MODEL_CASES) $(MODEL_BUILD) && \
	  $(MODEL_BUILD)/pen_model_harq_test $(MODEL_CASES) $(MODEL_BUILD) && \
	  $(MODEL_PYTHON) dv/check/check_galois.py $(MODEL_BUILD) $(MODEL_CASES) && \
	  $(MODEL_PYTHON) dv/check/check_state.py $(MODEL_BUILD) && \
	  $(MODEL_PYTHON) dv/check/check_reedsolo.py --check $(MODEL_BUILD); } 2>&1 | tee $(MODEL_BUILD)/test.log; \
	status=$$?; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3 } END { print p " passed, " f " failed" }' \
	  $(MODEL_BUILD)/test.log; \
	exit $$status

model-cer: $(MODEL_BUILD)/pen_model_cer
	$(MODEL_BUILD)/pen_model_cer $(MODEL_CASES)/ira_2048_1024.code $(MODEL_CER_TRIALS) 1
TEST_TARGETS += test-model
