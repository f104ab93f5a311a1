# =============================================================================
# unit.mk : frequency estimator and NCO unit tests
# =============================================================================

FRQ_DIR     := dv/unit/freq
FRQ_BUILD   := build/unit_freq
FRQ_SEED    ?= 1
FRQ_SRC     ?= rtl
FRQ_COMMON  := $(FRQ_SRC)/common/osd_pkg.sv $(sort $(wildcard $(FRQ_SRC)/common/*_if.sv))
FRQ_PKGS    := $(sort $(wildcard $(FRQ_SRC)/freq/*_pkg.sv))
FRQ_RTL     := $(FRQ_PKGS) $(filter-out %_pkg.sv,$(sort $(wildcard $(FRQ_SRC)/freq/*.sv)))
FRQ_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --output-groups 8 \
               --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1
FRQ_BUILD_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,--build-jobs $(or $(JOBS),4))
FRQ_RUNARGS := +verilator+seed+$(FRQ_SEED) +verilator+rand+reset+2

TEST_TARGETS += test-unit-freq
MUTANT_BUILDS += $(FRQ_BUILD)/p8/Vosd_freq_tb

.PHONY: test-unit-freq

test-unit-freq: test-unit-freq-p8 test-unit-freq-p64

$(FRQ_BUILD)/p%/Vosd_freq_tb: $(FRQ_DIR)/osd_freq_tb.sv $(FRQ_COMMON) $(FRQ_RTL)
	mkdir -p $(dir $@)
	+verilator $(FRQ_VFLAGS) $(FRQ_BUILD_JOBS) -GP=$* --top-module osd_freq_tb -Mdir $(dir $@) \
	  $(FRQ_COMMON) $(FRQ_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

$(FRQ_BUILD)/p%/stim.txt: $(FRQ_DIR)/osd_freq_ref.py | $(PYTHON)
	mkdir -p $(dir $@)
	$(PYTHON) $< gen $* $(dir $@)

test-unit-freq-p%: $(FRQ_BUILD)/p%/Vosd_freq_tb $(FRQ_BUILD)/p%/stim.txt | $(PYTHON)
	$< +stim=$(FRQ_BUILD)/p$*/stim.txt +log=$(FRQ_BUILD)/p$*/freq.log $(FRQ_RUNARGS) \
	  > $(FRQ_BUILD)/p$*/run.log 2>&1 || { tail -20 $(FRQ_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(FRQ_DIR)/osd_freq_ref.py check $* $(FRQ_BUILD)/p$*

.PRECIOUS: $(FRQ_BUILD)/p%/Vosd_freq_tb $(FRQ_BUILD)/p%/stim.txt
