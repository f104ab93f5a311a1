# =============================================================================
# unit.mk : monitor EVM and SNR unit tests
# =============================================================================

MON_DIR     := dv/unit/monitor
MON_BUILD   := build/unit_monitor
MON_SEED    ?= 1
MON_SRC     ?= rtl
MON_COMMON  := $(MON_SRC)/common/osd_pkg.sv $(sort $(wildcard $(MON_SRC)/common/*_if.sv)) \
               $(MON_SRC)/common/osd_ram_1r1w.sv
MON_RTL     := $(MON_SRC)/monitor/osd_monitor_if.sv \
               $(filter-out %_if.sv,$(sort $(wildcard $(MON_SRC)/monitor/*.sv)))
MON_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --output-groups 8 \
               --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1
MON_BUILD_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,--build-jobs $(or $(JOBS),4))
MON_RUNARGS := +verilator+seed+$(MON_SEED) +verilator+rand+reset+2

TEST_TARGETS += test-unit-monitor
MUTANT_BUILDS += $(MON_BUILD)/p8/Vosd_monitor_tb

.PHONY: test-unit-monitor

test-unit-monitor: test-unit-monitor-p8 test-unit-monitor-p64

$(MON_BUILD)/p%/Vosd_monitor_tb: $(MON_DIR)/osd_monitor_tb.sv $(MON_COMMON) $(MON_RTL)
	mkdir -p $(dir $@)
	+verilator $(MON_VFLAGS) $(MON_BUILD_JOBS) -GP=$* --top-module osd_monitor_tb -Mdir $(dir $@) \
	  $(MON_COMMON) $(MON_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

# stimulus is drawn at build time from the committed generator
$(MON_BUILD)/p%/stim.txt: $(MON_DIR)/osd_monitor_ref.py | $(PYTHON)
	mkdir -p $(dir $@)
	$(PYTHON) $< gen $* $(MON_SEED) $(dir $@)

test-unit-monitor-p%: $(MON_BUILD)/p%/Vosd_monitor_tb $(MON_BUILD)/p%/stim.txt | $(PYTHON)
	$< +stim=$(MON_BUILD)/p$*/stim.txt +log=$(MON_BUILD)/p$*/monitor.log $(MON_RUNARGS) \
	  > $(MON_BUILD)/p$*/run.log 2>&1 || { tail -20 $(MON_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(MON_DIR)/osd_monitor_ref.py check $* $(MON_BUILD)/p$*

.PRECIOUS: $(MON_BUILD)/p%/Vosd_monitor_tb $(MON_BUILD)/p%/stim.txt
