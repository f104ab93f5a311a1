# =============================================================================
# unit.mk : carrier recovery unit tests
# =============================================================================

CAR_DIR     := dv/unit/carrier
CAR_BUILD   := build/unit_carrier
CAR_SEED    ?= 1
CAR_SRC     ?= rtl
CAR_COMMON  := $(CAR_SRC)/common/osd_pkg.sv $(sort $(wildcard $(CAR_SRC)/common/*_if.sv)) \
               $(CAR_SRC)/common/osd_ram_1p.sv $(CAR_SRC)/common/osd_ram_1r1w.sv
CAR_PKGS    := $(wildcard $(CAR_SRC)/carrier/*_tables_pkg.sv) \
               $(filter-out %_tables_pkg.sv,$(wildcard $(CAR_SRC)/carrier/*_pkg.sv))
CAR_RTL     := $(CAR_PKGS) $(filter-out %_pkg.sv,$(sort $(wildcard $(CAR_SRC)/carrier/*.sv)))
CAR_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --output-groups 8 \
               --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1
CAR_BUILD_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,--build-jobs $(or $(JOBS),4))
CAR_RUNARGS := +verilator+seed+$(CAR_SEED) +verilator+rand+reset+2

# every offset at P = 8, a subset at P = 64 to keep the run short
CAR_PROFILE_8  := full
CAR_PROFILE_64 := short

TEST_TARGETS += test-unit-carrier
MUTANT_BUILDS += $(CAR_BUILD)/p8/Vosd_carrier_tb

.PHONY: test-unit-carrier

test-unit-carrier: test-unit-carrier-p8 test-unit-carrier-p64

$(CAR_BUILD)/p%/Vosd_carrier_tb: $(CAR_DIR)/osd_carrier_tb.sv $(CAR_COMMON) $(CAR_RTL)
	mkdir -p $(dir $@)
	+verilator $(CAR_VFLAGS) $(CAR_BUILD_JOBS) -GP=$* --top-module osd_carrier_tb -Mdir $(dir $@) \
	  $(CAR_COMMON) $(CAR_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

# stimulus is drawn at build time from the committed generator
$(CAR_BUILD)/p%/stim.txt: $(CAR_DIR)/osd_carrier_ref.py | $(PYTHON)
	mkdir -p $(dir $@)
	$(PYTHON) $< gen $* $(CAR_PROFILE_$*) $(dir $@)

test-unit-carrier-p%: $(CAR_BUILD)/p%/Vosd_carrier_tb $(CAR_BUILD)/p%/stim.txt | $(PYTHON)
	$< +stim=$(CAR_BUILD)/p$*/stim.txt +log=$(CAR_BUILD)/p$*/carrier.log $(CAR_RUNARGS) \
	  > $(CAR_BUILD)/p$*/run.log 2>&1 || { tail -20 $(CAR_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(CAR_DIR)/osd_carrier_ref.py check $* $(CAR_BUILD)/p$*

.PRECIOUS: $(CAR_BUILD)/p%/Vosd_carrier_tb $(CAR_BUILD)/p%/stim.txt
