# =============================================================================
# unit.mk : tap update unit tests
# =============================================================================

TAP_DIR     := dv/unit/tap_update
TAP_BUILD   := build/unit_tap_update
TAP_SEED    ?= 1
TAP_SRC     ?= rtl
TAP_GRAD_LAT ?= 7
TAP_COMMON  := $(TAP_SRC)/common/osd_pkg.sv $(sort $(wildcard $(TAP_SRC)/common/*_if.sv)) \
               $(TAP_SRC)/common/osd_ram_1p.sv $(TAP_SRC)/common/osd_ram_1r1w.sv
TAP_RTL     := $(sort $(wildcard $(TAP_SRC)/tap_update/*.sv))
TAP_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --output-groups 8 \
               --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1
TAP_BUILD_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,--build-jobs $(or $(JOBS),4))
TAP_RUNARGS := +verilator+seed+$(TAP_SEED) +verilator+rand+reset+2

TEST_TARGETS += test-unit-tap-update
MUTANT_BUILDS += $(TAP_BUILD)/p8/Vosd_tap_update_tb

.PHONY: test-unit-tap-update

test-unit-tap-update: test-unit-tap-update-p8 test-unit-tap-update-p64

$(TAP_BUILD)/p%/Vosd_tap_update_tb: $(TAP_DIR)/osd_tap_update_tb.sv $(TAP_COMMON) $(TAP_RTL)
	mkdir -p $(dir $@)
	+verilator $(TAP_VFLAGS) $(TAP_BUILD_JOBS) -GP=$* --top-module osd_tap_update_tb -Mdir $(dir $@) \
	  $(TAP_COMMON) $(TAP_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

test-unit-tap-update-p%: $(TAP_BUILD)/p%/Vosd_tap_update_tb | $(PYTHON)
	$< +log=$(TAP_BUILD)/p$*/tap_update.log +seed=$(TAP_SEED) $(TAP_RUNARGS) \
	  > $(TAP_BUILD)/p$*/run.log 2>&1 || { tail -20 $(TAP_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(TAP_DIR)/osd_tap_update_check.py $* $(TAP_BUILD)/p$*/tap_update.log \
	  $(TAP_GRAD_LAT) || $(call unit_known,unit:tap_update)

.PRECIOUS: $(TAP_BUILD)/p%/Vosd_tap_update_tb

# -----------------------------------------------------------------------------
# PMD seed taps against the reference model's seed engine
# -----------------------------------------------------------------------------
TAP_PMD_BUILD := build/unit_tap_pmd
TAP_PMD_MODEL := $(addprefix dv/model/,osd_model_math.c osd_model_gen.c osd_model_rx.c \
                   osd_model_pmd.c)

TEST_TARGETS += test-unit-tap-pmd
MUTANT_BUILDS += $(TAP_PMD_BUILD)/p8/Vosd_tap_pmd_tb

.PHONY: test-unit-tap-pmd

test-unit-tap-pmd: test-unit-tap-pmd-p8 test-unit-tap-pmd-p64

# A failing check listed in the known failures is reported and passes.
unit_known = { grep -Eq '^$(1)([[:space:]]|$$)' dv/tests/known_failures.txt \
               && echo "KNOWN $(1) (dv/tests/known_failures.txt)"; }

# The check calls the model through ctypes, so the model is built shared.
$(TAP_PMD_BUILD)/libosd_model_ref.so: $(TAP_PMD_MODEL) dv/model/osd_model.h
	mkdir -p $(dir $@)
	$(CC) -O2 -std=gnu11 -fPIC -shared -Idv/model $(TAP_PMD_MODEL) -o $@ -lm -lpthread

$(TAP_PMD_BUILD)/p%/Vosd_tap_pmd_tb: $(TAP_DIR)/osd_tap_pmd_tb.sv $(TAP_COMMON) $(TAP_RTL)
	mkdir -p $(dir $@)
	+verilator $(TAP_VFLAGS) $(TAP_BUILD_JOBS) -GP=$* --top-module osd_tap_pmd_tb -Mdir $(dir $@) \
	  $(TAP_COMMON) $(TAP_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

test-unit-tap-pmd-p%: $(TAP_PMD_BUILD)/p%/Vosd_tap_pmd_tb $(TAP_PMD_BUILD)/libosd_model_ref.so \
                      | $(PYTHON)
	$< +log=$(TAP_PMD_BUILD)/p$*/tap_pmd.log +seed=$(TAP_SEED) $(TAP_RUNARGS) \
	  > $(TAP_PMD_BUILD)/p$*/run.log 2>&1 || { tail -20 $(TAP_PMD_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(TAP_DIR)/osd_tap_pmd_check.py $(TAP_PMD_BUILD)/libosd_model_ref.so \
	  $(TAP_PMD_BUILD)/p$*/tap_pmd.log || $(call unit_known,unit:tap_pmd)

.PRECIOUS: $(TAP_PMD_BUILD)/p%/Vosd_tap_pmd_tb
