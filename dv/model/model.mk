REPO_ROOT ?= .
MODEL_BUILD ?= $(REPO_ROOT)/build/model
MODEL_DIR := $(REPO_ROOT)/dv/model

# folder of svdpi.h, needed by model-lib only
SVDPI_INCLUDE ?=

MODEL_CC ?= gcc
MODEL_CFLAGS ?= -O2 -Wall -Wextra -std=gnu99
MODEL_LIBS := -lm -lpthread

MODEL_CORE := $(addprefix $(MODEL_DIR)/,pls_code.c pls_decoder.c pls_bf.c pls_channel.c pls_model.c pls_nand.c pls_policy.c pls_stats.c pls_write.c)
MODEL_HEADERS := $(addprefix $(MODEL_DIR)/,pls_model.h pls_model_internal.h pls_code_table.h pls_stats.h)

.PHONY: model-lib model-test bf-test stats-test fer code-table code-table-check

model-lib: $(MODEL_BUILD)/libpls_model.so

$(MODEL_BUILD)/libpls_model.so: $(MODEL_CORE) $(MODEL_DIR)/pls_model_dpi.c $(MODEL_HEADERS)
	@test -f "$(SVDPI_INCLUDE)/svdpi.h" || { echo "SVDPI_INCLUDE must name the folder of svdpi.h" >&2; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -fPIC -shared -I$(MODEL_DIR) -I$(SVDPI_INCLUDE) -o $@ \
		$(MODEL_CORE) $(MODEL_DIR)/pls_model_dpi.c $(MODEL_LIBS)

$(MODEL_BUILD)/pls_model_test: $(MODEL_CORE) $(MODEL_DIR)/pls_model_test.c $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_CORE) $(MODEL_DIR)/pls_model_test.c $(MODEL_LIBS)

$(MODEL_BUILD)/pls_bf_test: $(MODEL_CORE) $(MODEL_DIR)/pls_bf_test.c $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_CORE) $(MODEL_DIR)/pls_bf_test.c $(MODEL_LIBS)

$(MODEL_BUILD)/pls_stats_test: $(MODEL_DIR)/pls_stats.c $(MODEL_DIR)/pls_stats_test.c $(MODEL_DIR)/pls_stats.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/pls_stats.c $(MODEL_DIR)/pls_stats_test.c

$(MODEL_BUILD)/pls_fer: $(MODEL_CORE) $(MODEL_DIR)/pls_fer.c $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_CORE) $(MODEL_DIR)/pls_fer.c $(MODEL_LIBS)

$(MODEL_BUILD)/pls_code_gen: $(MODEL_DIR)/pls_code_gen.c
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lm

model-test: $(MODEL_BUILD)/pls_model_test
	$(MODEL_BUILD)/pls_model_test

bf-test: $(MODEL_BUILD)/pls_bf_test
	$(MODEL_BUILD)/pls_bf_test

stats-test: $(MODEL_BUILD)/pls_stats_test
	$(MODEL_BUILD)/pls_stats_test

# worker threads and points, for example FER_ARGS='-t 3' or FER_ARGS='-t 3 2k'
FER_ARGS ?=

fer: $(MODEL_BUILD)/pls_fer
	$(MODEL_BUILD)/pls_fer $(FER_ARGS)

code-table: $(MODEL_BUILD)/pls_code_gen
	$(MODEL_BUILD)/pls_code_gen $(REPO_ROOT)/rtl/pls_code_table.vh $(MODEL_DIR)/pls_code_table.h

code-table-check: $(MODEL_BUILD)/pls_code_gen
	$(MODEL_BUILD)/pls_code_gen $(MODEL_BUILD)/pls_code_table.vh $(MODEL_BUILD)/pls_code_table.h
	diff -q $(MODEL_BUILD)/pls_code_table.vh $(REPO_ROOT)/rtl/pls_code_table.vh
	diff -q $(MODEL_BUILD)/pls_code_table.h $(MODEL_DIR)/pls_code_table.h

.PHONY: code-test

$(MODEL_BUILD)/pls_code_test: $(MODEL_DIR)/pls_code.c $(MODEL_DIR)/pls_code_test.c $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/pls_code.c $(MODEL_DIR)/pls_code_test.c -lm

code-test: $(MODEL_BUILD)/pls_code_test
	$(MODEL_BUILD)/pls_code_test
