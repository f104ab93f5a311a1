# =============================================================================
# unit.mk : seed engine and handover half unit tests
# =============================================================================

SEED_DIR     := dv/unit/tap_seed
SEED_BUILD   := build/unit_tap_seed
SEED_SEED    ?= 1
SEED_COMMON  := rtl/common/osd_pkg.sv $(sort $(wildcard rtl/common/*_if.sv)) \
                rtl/common/osd_ram_1p.sv rtl/common/osd_ram_1r1w.sv
SEED_RTL     := $(sort $(wildcard rtl/tap_update/*.sv))
SEED_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique --output-groups 8 \
                --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1
SEED_JOBS     = $(if $(findstring jobserver,$(MAKEFLAGS)),,--build-jobs $(or $(JOBS),4))
SEED_RUNARGS := +verilator+seed+$(SEED_SEED) +verilator+rand+reset+2
SEED_MODEL   := build/unit_tap_pmd/libosd_model_ref.so

TEST_TARGETS  += test-unit-tap-seed test-unit-tap-half
MUTANT_BUILDS += $(SEED_BUILD)/engine/Vosd_tap_seed_tb $(SEED_BUILD)/p8/Vosd_tap_half_tb

.PHONY: test-unit-tap-seed test-unit-tap-half

# -----------------------------------------------------------------------------
# Seed engine alone
# -----------------------------------------------------------------------------
$(SEED_BUILD)/engine/Vosd_tap_seed_tb: $(SEED_DIR)/osd_tap_seed_tb.sv $(SEED_COMMON) $(SEED_RTL)
	mkdir -p $(dir $@)
	+verilator $(SEED_VFLAGS) $(SEED_JOBS) --top-module osd_tap_seed_tb -Mdir $(dir $@) \
	  $(SEED_COMMON) $(SEED_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

test-unit-tap-seed: $(SEED_BUILD)/engine/Vosd_tap_seed_tb $(SEED_MODEL) | $(PYTHON)
	$< +log=$(SEED_BUILD)/engine/tap_seed.log +seed=$(SEED_SEED) $(SEED_RUNARGS) \
	  > $(SEED_BUILD)/engine/run.log 2>&1 || { tail -20 $(SEED_BUILD)/engine/run.log; exit 1; }
	$(PYTHON) $(SEED_DIR)/osd_tap_seed_check.py $(SEED_MODEL) $(SEED_BUILD)/engine/tap_seed.log \
	  || $(call unit_known,unit:tap_seed)

.PRECIOUS: $(SEED_BUILD)/engine/Vosd_tap_seed_tb

# -----------------------------------------------------------------------------
# Handover buffer against the age of the decision
# -----------------------------------------------------------------------------
test-unit-tap-half: test-unit-tap-half-p8 test-unit-tap-half-p64

$(SEED_BUILD)/p%/Vosd_tap_half_tb: $(SEED_DIR)/osd_tap_half_tb.sv $(SEED_COMMON) $(SEED_RTL)
	mkdir -p $(dir $@)
	+verilator $(SEED_VFLAGS) $(SEED_JOBS) -GP=$* --top-module osd_tap_half_tb -Mdir $(dir $@) \
	  $(SEED_COMMON) $(SEED_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

test-unit-tap-half-p%: $(SEED_BUILD)/p%/Vosd_tap_half_tb $(SEED_MODEL) | $(PYTHON)
	$< +log=$(SEED_BUILD)/p$*/tap_half.log +seed=$(SEED_SEED) $(SEED_RUNARGS) \
	  > $(SEED_BUILD)/p$*/run.log 2>&1 || { tail -20 $(SEED_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(SEED_DIR)/osd_tap_half_check.py $(SEED_MODEL) $(SEED_BUILD)/p$*/tap_half.log \
	  || $(call unit_known,unit:tap_half)

.PRECIOUS: $(SEED_BUILD)/p%/Vosd_tap_half_tb
