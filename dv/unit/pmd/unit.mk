# =============================================================================
# unit.mk : PMD estimate of the timing unit
# =============================================================================

PMD_DIR     := dv/unit/pmd
PMD_BUILD   := build/unit_pmd
PMD_SEED    ?= 1
PMD_SRC     ?= rtl
PMD_COMMON  := $(PMD_SRC)/common/osd_pkg.sv $(sort $(wildcard $(PMD_SRC)/common/*_if.sv)) \
               $(PMD_SRC)/common/osd_ram_1p.sv $(PMD_SRC)/common/osd_ram_1r1w.sv
# the timing unit takes its tree and Farrow coefficient modules from the front end
PMD_RTL     := $(sort $(wildcard $(PMD_SRC)/timing/*.sv)) $(PMD_SRC)/frontend/osd_tree_sum.sv \
               $(PMD_SRC)/frontend/osd_lagrange_coef.sv
PMD_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --output-groups 8 \
               --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1
PMD_BUILD_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,--build-jobs $(or $(JOBS),4))
PMD_RUNARGS := +verilator+seed+$(PMD_SEED) +verilator+rand+reset+2

# model archive for the bursts, shared model for the reference estimate
PMD_MODEL_LIB := build/model/libosd_model.a
PMD_MODEL_SO  := $(PMD_BUILD)/libosd_model_ref.so
PMD_MODEL_SRC := $(addprefix dv/model/,osd_model_math.c osd_model_gen.c osd_model_rx.c \
                   osd_model_pmd.c)

TEST_TARGETS += test-unit-pmd
MUTANT_BUILDS += $(PMD_BUILD)/p8/Vosd_timing_pmd_tb

.PHONY: test-unit-pmd

test-unit-pmd: test-unit-pmd-p8 test-unit-pmd-p64

$(PMD_MODEL_SO): $(PMD_MODEL_SRC) dv/model/osd_model.h
	mkdir -p $(dir $@)
	$(CC) -O2 -std=gnu11 -fPIC -shared -Idv/model $(PMD_MODEL_SRC) -o $@ -lm -lpthread

$(PMD_BUILD)/p%/Vosd_timing_pmd_tb: $(PMD_DIR)/osd_timing_pmd_tb.sv $(PMD_COMMON) $(PMD_RTL) \
                                    $(PMD_MODEL_LIB)
	mkdir -p $(dir $@)
	+verilator $(PMD_VFLAGS) $(PMD_BUILD_JOBS) -GP=$* --top-module osd_timing_pmd_tb -Mdir $(dir $@) \
	  +incdir+dv/model $(PMD_COMMON) $(PMD_RTL) $< $(abspath $(PMD_MODEL_LIB)) \
	  -LDFLAGS "-lm -lpthread" -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

test-unit-pmd-p%: $(PMD_BUILD)/p%/Vosd_timing_pmd_tb $(PMD_MODEL_SO) | $(PYTHON)
	$< +log=$(PMD_BUILD)/p$*/timing_pmd.log +seed=$(PMD_SEED) $(PMD_RUNARGS) \
	  > $(PMD_BUILD)/p$*/run.log 2>&1 || { tail -20 $(PMD_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(PMD_DIR)/osd_timing_pmd_check.py $* $(PMD_MODEL_SO) $(PMD_BUILD)/p$*/timing_pmd.log \
	  || $(call unit_known,unit:pmd)

.PRECIOUS: $(PMD_BUILD)/p%/Vosd_timing_pmd_tb
