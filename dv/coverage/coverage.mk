# =============================================================================
# coverage.mk : line, branch and cover-point coverage at P = 8
# =============================================================================

COV_DIR     := dv/coverage
COV_BUILD   := build/cov
COV_DATA    := $(COV_BUILD)/data
COV_SEED    ?= $(TB_SEED)
COV_MIN     ?= 90
COV_FLAGS   := --coverage-line --coverage-user
COV_SVA     := $(sort $(wildcard $(COV_DIR)/osd_cov_*.sv)) $(COV_DIR)/osd_cov_dpi.cpp
COV_UNITS   := carrier freq stokes tap_update
COV_RUNS    := top $(addprefix unit_,$(COV_UNITS)) unit_stokes_solver

# Verilator 5.052 no longer finds the mailbox class of the testbench when a
# covergroup is read before it, so the cover modules come last.
#
# Every instrumented build is a plain build of tb.mk or a unit.mk with its
# folder, flags and run arguments overridden, so the recipes stay in one place.
COV_MAKE = $(MAKE) --no-print-directory
COV_RUNARGS = +verilator+seed+$(COV_SEED) +verilator+rand+reset+2 \
              +verilator+coverage+file+$(abspath $(COV_DATA))/$(1).dat

.PHONY: coverage coverage-report $(addprefix cov-,$(COV_RUNS))

coverage: $(addprefix cov-,$(COV_RUNS))
	$(COV_REPORT)

# Each test of the default list writes its own database, named by the cover
# module after the test. A run keeps its exit status for the test target and
# goes on, so that a failing test still leaves its coverage.
COV_STATUS = echo $$? > $(COV_BUILD)/$(1).status

cov-top: $(MODEL_LIB) $(PYTHON)
	mkdir -p $(COV_DATA)/top
	rm -f $(COV_DATA)/top/*.dat
	+OSD_COV_DIR=$(abspath $(COV_DATA)/top) $(COV_MAKE) TB_BUILD=$(COV_BUILD) TB_SEED=$(COV_SEED) \
	  TB_VFLAGS='$(TB_VFLAGS) $(COV_FLAGS)' TB_SOURCES='$(TB_SOURCES) $(COV_SVA)' \
	  TB_DEPS='$(TB_DEPS) $(COV_SVA)' test-list-p8; \
	  $(call COV_STATUS,top)

# Unit runs: name, variable prefix of its unit.mk, extra prerequisites,
# extra overrides and the unit.mk target.
define COV_UNIT
cov-$(1): $(PYTHON) $(3)
	mkdir -p $(COV_DATA)
	rm -f $(COV_DATA)/$(1).dat
	+$$(COV_MAKE) $(2)_BUILD=$(COV_BUILD)/$(patsubst %_solver,%,$(1)) \
	  $(2)_VFLAGS='$$($(2)_VFLAGS) $(COV_FLAGS)' $(4) \
	  $(2)_RUNARGS='$$(call COV_RUNARGS,$(1))' $(5); \
	  $$(call COV_STATUS,$(1))
endef

$(eval $(call COV_UNIT,unit_carrier,CAR,,,test-unit-carrier-p8))
$(eval $(call COV_UNIT,unit_freq,FRQ,,,test-unit-freq-p8))

# The tap-update bench also reaches the re-seed cover points.
$(eval $(call COV_UNIT,unit_tap_update,TAP,,TAP_RTL='$$(TAP_RTL) $(COV_DIR)/osd_cov_tap.sv',test-unit-tap-update-p8))
$(eval $(call COV_UNIT,unit_stokes,STK,$(MODEL_LIB),,test-unit-stokes-p8))
$(eval $(call COV_UNIT,unit_stokes_solver,STK,,,test-unit-stokes-solver))

# -----------------------------------------------------------------------------
# P = 8 tests shared with the test target
# -----------------------------------------------------------------------------
# When one make runs both test and coverage, as CI does, the P = 8 runs of
# test are the instrumented runs above, so no P = 8 test runs twice. The
# plain P = 8 builds are still made for the mutant copies. Explicit rules
# take the place of the pattern rules of tb.mk and the unit.mk files. The
# solver bench has an explicit rule of its own, so it runs in both.
ifneq ($(and $(filter test,$(MAKECMDGOALS)),$(filter coverage,$(MAKECMDGOALS))),)
COV_SHARED := test-list-p8:top test-unit-carrier-p8:unit_carrier test-unit-freq-p8:unit_freq \
              test-unit-tap-update-p8:unit_tap_update test-unit-stokes-p8:unit_stokes

define COV_SHARE
$(1): cov-$(2)
	@exit $$$$(cat $(COV_BUILD)/$(2).status)
endef

$(foreach pair,$(COV_SHARED),$(eval $(call COV_SHARE,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair))))))
endif

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
define COV_REPORT
verilator_coverage --write $(COV_BUILD)/merged.dat $(wildcard $(COV_DATA)/*.dat $(COV_DATA)/top/*.dat)
rm -rf $(COV_BUILD)/annotate
verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null
$(or $(PYTHON),python3) $(COV_DIR)/osd_cov_report.py --min $(COV_MIN) \
  --exclusions $(COV_DIR)/exclusions.txt --tests $(TB_DIR)/tests.txt --data $(COV_DATA) \
  --units $(filter-out top,$(COV_RUNS)) --summary $(COV_BUILD)/summary.txt \
  --missed $(COV_BUILD)/missed.txt $(COV_BUILD)/merged.dat
endef

# report of the databases already written
coverage-report:
	$(COV_REPORT)
