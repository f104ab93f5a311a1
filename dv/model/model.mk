# =============================================================================
# model.mk : reference model library, statistics and self-test
# =============================================================================

MODEL_DIR     := dv/model
MODEL_BUILD   := build/model
MODEL_CC      ?= gcc
MODEL_THREADS ?= 8
MODEL_VLT_INC := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
MODEL_CFLAGS  := -O2 -std=gnu11 -Wall -Wextra -I$(MODEL_DIR) -I$(MODEL_VLT_INC)
MODEL_LDLIBS  := -lm -lpthread

MODEL_CORE    := $(addprefix $(MODEL_DIR)/,osd_model_math.c osd_model_gen.c osd_model_rx.c osd_model_dpi.c)
MODEL_OBJS    := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/%.o,$(MODEL_CORE))
MODEL_HDRS    := $(MODEL_DIR)/osd_model.h

# Testbench builds link this archive and include osd_model_dpi.svh
MODEL_LIB     := $(MODEL_BUILD)/libosd_model.a

.PHONY: model-lib model-stats model-dgd model-selftest

model-lib: $(MODEL_LIB)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.c $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/osd_stats: $(MODEL_DIR)/osd_stats.c $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_LIB) $(MODEL_LDLIBS) -o $@

$(MODEL_BUILD)/osd_selftest: $(MODEL_DIR)/osd_selftest.c $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_LIB) $(MODEL_LDLIBS) -o $@

# 20,000 QPSK bursts at the acquisition conditions of the specification
model-stats: $(MODEL_BUILD)/osd_stats
	$(MODEL_BUILD)/osd_stats -n 20000 -j $(MODEL_THREADS) -s 1

# 1,000 bursts at half a symbol of DGD, power split evenly between the principal states
model-dgd: $(MODEL_BUILD)/osd_stats
	$(MODEL_BUILD)/osd_stats -n 1000 -j $(MODEL_THREADS) -s 2 -d 0.5 -D -E

model-selftest: $(MODEL_BUILD)/osd_selftest
	$(MODEL_BUILD)/osd_selftest
