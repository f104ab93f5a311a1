# =============================================================================
# unit.mk : Stokes estimator unit tests
# =============================================================================

STK_DIR     := dv/unit/stokes
STK_BUILD   := build/unit_stokes
STK_SEED    ?= 1
STK_JOBS    := dv/tests/cases/stokes_solver_jobs.txt
STK_COMMON  := rtl/common/osd_pkg.sv $(sort $(wildcard rtl/common/*_if.sv)) \
               rtl/common/osd_ram_1p.sv rtl/common/osd_ram_1r1w.sv
STK_RTL     := $(sort $(wildcard rtl/stokes/*.sv))
STK_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --output-groups 8 \
               --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1
STK_BUILD_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,--build-jobs $(or $(JOBS),4))
STK_RUNARGS := +verilator+seed+$(STK_SEED) +verilator+rand+reset+2

# model archive for the sample streams of the whole unit
STK_MODEL_LIB := build/model/libosd_model.a

TEST_TARGETS += test-unit-stokes
MUTANT_BUILDS += $(STK_BUILD)/p8/Vosd_stokes_tb

.PHONY: test-unit-stokes test-unit-stokes-solver

test-unit-stokes: test-unit-stokes-solver test-unit-stokes-p8 test-unit-stokes-p64

# -----------------------------------------------------------------------------
# Job list, committed together with its generator
# -----------------------------------------------------------------------------
$(STK_JOBS): $(STK_DIR)/osd_stokes_cases.py | $(PYTHON)
	$(PYTHON) $< $@

# -----------------------------------------------------------------------------
# Solver alone
# -----------------------------------------------------------------------------
$(STK_BUILD)/solver/Vosd_stokes_solver_tb: $(STK_DIR)/osd_stokes_solver_tb.sv $(STK_COMMON) $(STK_RTL)
	mkdir -p $(dir $@)
	+verilator $(STK_VFLAGS) $(STK_BUILD_JOBS) --top-module osd_stokes_solver_tb -Mdir $(dir $@) \
	  $(STK_COMMON) $(STK_RTL) $< -o $(notdir $@) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; exit 1; }

test-unit-stokes-solver: $(STK_BUILD)/solver/Vosd_stokes_solver_tb $(STK_JOBS) | $(PYTHON)
	$< +jobs=$(STK_JOBS) +log=$(STK_BUILD)/solver/solver.log $(STK_RUNARGS) \
	  > $(STK_BUILD)/solver/run.log 2>&1 || { tail -20 $(STK_BUILD)/solver/run.log; exit 1; }
	$(PYTHON) $(STK_DIR)/osd_stokes_check.py solver $(STK_JOBS) $(STK_BUILD)/solver/solver.log

# -----------------------------------------------------------------------------
# Whole unit, sample streams from the reference model
# -----------------------------------------------------------------------------
$(STK_BUILD)/p%/Vosd_stokes_tb: $(STK_DIR)/osd_stokes_tb.sv $(STK_COMMON) $(STK_RTL) $(STK_MODEL_LIB)
	mkdir -p $(dir $@)
	+verilator $(STK_VFLAGS) $(STK_BUILD_JOBS) -GP=$* --top-module osd_stokes_tb -Mdir $(dir $@) +incdir+dv/model \
	  $(STK_COMMON) $(STK_RTL) $< $(abspath $(STK_MODEL_LIB)) -LDFLAGS "-lm -lpthread" \
	  -o $(notdir $@) > $(dir $@)build.log 2>&1 || { tail -30 $(dir $@)build.log; exit 1; }

test-unit-stokes-p%: $(STK_BUILD)/p%/Vosd_stokes_tb | $(PYTHON)
	$< +log=$(STK_BUILD)/p$*/unit.log +seed=$(STK_SEED) $(STK_RUNARGS) \
	  > $(STK_BUILD)/p$*/run.log 2>&1 || { tail -20 $(STK_BUILD)/p$*/run.log; exit 1; }
	$(PYTHON) $(STK_DIR)/osd_stokes_check.py unit $* $(STK_BUILD)/p$*/unit.log

# keep the pattern-built binaries between runs
.PRECIOUS: $(STK_BUILD)/p%/Vosd_stokes_tb
