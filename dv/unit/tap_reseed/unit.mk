# =============================================================================
# unit.mk : centred re-seed against the seed offsets
# =============================================================================

RESEED_DIR     := dv/unit/tap_reseed
RESEED_BUILD   := build/unit_tap_reseed
RESEED_SEED    ?= 1
RESEED_COMMON  := rtl/common/osd_pkg.sv $(sort $(wildcard rtl/common/*_if.sv)) \
                  rtl/common/osd_ram_1p.sv rtl/common/osd_ram_1r1w.sv
RESEED_RTL     := $(sort $(wildcard rtl/tap_update/*.sv))
RESEED_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique --output-groups 8 \
                  --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1
RESEED_JOBS     = $(if $(findstring jobserver,$(MAKEFLAGS)),,--build-jobs $(or $(JOBS),4))
RESEED_RUNARGS := +verilator+seed+$(RESEED_SEED) +verilator+rand+reset+2
RESEED_MODEL   := build/unit_tap_pmd/libosd_model_ref.so

TEST_TARGETS  += test-unit-tap-reseed
MUTANT_BUILDS += $(RESEED_BUILD)/p8/Vosd_tap_reseed_tb

.PHONY: test-unit-tap-reseed

test-unit-tap-reseed: test-unit-tap-reseed-p8 test-unit-tap-reseed-p64

$(RESEED_BUILD)/p%/Vosd_tap_reseed_tb: $(RESEED_DIR)/osd_tap_reseed_tb.sv $(RESEED_COMMON) \
                                       $(RESEED_RTL)
	mkdir -p $(dir $@)
	+verilator $(RESEED_VFLAGS) $(RESEED_JOBS) -GP=$* --top-module osd_tap_reseed_tb -Mdir $(dir $@) \
	  $(RESEED_COMMON) $(RESEED_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

test-unit-tap-reseed-p%: $(RESEED_BUILD)/p%/Vosd_tap_reseed_tb $(RESEED_MODEL) | $(PYTHON)
	$< +log=$(RESEED_BUILD)/p$*/tap_reseed.log +seed=$(RESEED_SEED) $(RESEED_RUNARGS) \
	  > $(RESEED_BUILD)/p$*/run.log 2>&1 || { tail -20 $(RESEED_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(RESEED_DIR)/osd_tap_reseed_check.py $(RESEED_MODEL) \
	  $(RESEED_BUILD)/p$*/tap_reseed.log || $(call unit_known,unit:tap_reseed)

.PRECIOUS: $(RESEED_BUILD)/p%/Vosd_tap_reseed_tb
