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

MODEL_CORE    := $(addprefix $(MODEL_DIR)/,osd_model_math.c osd_model_gen.c osd_model_rx.c osd_model_pmd.c osd_model_dpi.c)
MODEL_OBJS    := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/%.o,$(MODEL_CORE))
MODEL_HDRS    := $(MODEL_DIR)/osd_model.h

# Testbench builds link this archive and include osd_model_dpi.svh
MODEL_LIB     := $(MODEL_BUILD)/libosd_model.a

.PHONY: model-lib model-stats model-stats16 model-ber16 model-penalty16 model-dgd model-selftest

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

# QAM_CFG of the 16QAM runs, the register reset value
MODEL_QAM_CFG ?= 0x000F0899

# 20,000 DP-16QAM bursts at the 16QAM acquisition point, same channel conditions
model-stats16: $(MODEL_BUILD)/osd_stats
	$(MODEL_BUILD)/osd_stats -q -e 14 -n 20000 -j $(MODEL_THREADS) -s 1 --qam-cfg $(MODEL_QAM_CFG)

# DP-16QAM BER against Es/N0 at 500 kHz linewidth, penalty at BER 1e-3 against the Gray theory
MODEL_BER16_ESN0 ?= 17 18 19 20 21
MODEL_BER16_OPTS ?= -q -n 100 -l 512 -s 1 -L 500e3 --qam-cfg $(MODEL_QAM_CFG)

model-ber16: $(MODEL_BUILD)/osd_stats
	rm -f $(MODEL_BUILD)/ber16.txt
	for e in $(MODEL_BER16_ESN0); do \
	  $(MODEL_BUILD)/osd_stats $(MODEL_BER16_OPTS) -e $$e -j $(MODEL_THREADS) -t 0 | \
	    awk -v e=$$e '/payload BER/ { print e, $$3; exit }' >> $(MODEL_BUILD)/ber16.txt; \
	done
	cat $(MODEL_BUILD)/ber16.txt
	python3 $(MODEL_DIR)/osd_ber_theory.py penalty $(MODEL_BUILD)/ber16.txt 1.0 qam16

# DP-16QAM penalty at the top-level penalty test's channel (nominal power, DGD up to 0.25, 128 cycles)
MODEL_PEN16_ESN0 ?= 16 17 18 19 20
MODEL_PEN16_OPTS ?= -q -n 300 -l 128 -w 0 -d 0.25 -s 1 -L 500e3 --qam-cfg $(MODEL_QAM_CFG)

model-penalty16: $(MODEL_BUILD)/osd_stats
	rm -f $(MODEL_BUILD)/penalty16.txt
	for e in $(MODEL_PEN16_ESN0); do \
	  $(MODEL_BUILD)/osd_stats $(MODEL_PEN16_OPTS) -e $$e -j $(MODEL_THREADS) -t 0 | \
	    awk -v e=$$e '/payload BER/ { print e, $$3; exit }' >> $(MODEL_BUILD)/penalty16.txt; \
	done
	cat $(MODEL_BUILD)/penalty16.txt
	python3 $(MODEL_DIR)/osd_ber_theory.py penalty $(MODEL_BUILD)/penalty16.txt 1.0 qam16

# 1,000 bursts at half a symbol of DGD, power split evenly between the principal states
model-dgd: $(MODEL_BUILD)/osd_stats
	$(MODEL_BUILD)/osd_stats -n 1000 -j $(MODEL_THREADS) -s 2 -d 0.5 -D -E

model-selftest: $(MODEL_BUILD)/osd_selftest
	$(MODEL_BUILD)/osd_selftest
