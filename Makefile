# =============================================================================
# Makefile : lint, test, elaboration and implementation targets
# =============================================================================

SHELL      := /bin/bash
BUILD      := build
RTL_F      := rtl/osd.f
WAIVERS    := rtl/lint/osd_waivers.vlt
VENV       := $(BUILD)/venv
PYTHON     := $(VENV)/bin/python
PRODUCT_P  := 64
LAYOUT_P   := 8
BUILDS_P   := $(PRODUCT_P) $(LAYOUT_P)
JOBS       ?= $(shell nproc)

export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang elab test venv clean mutants mutant-test formal

all: lint test elab

# -----------------------------------------------------------------------------
# Python environment for the model scripts
# -----------------------------------------------------------------------------
$(PYTHON):
	/usr/bin/python3 -m venv --system-site-packages $(VENV)
	$(PYTHON) -m pip install --quiet --disable-pip-version-check scipy

venv: $(PYTHON)

# -----------------------------------------------------------------------------
# Lint, both shipped builds
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-p,$(BUILDS_P))
lint-slang: $(addprefix lint-slang-p,$(BUILDS_P))

lint-verilator-p%:
	@echo "verilator lint P=$*"
	@verilator --lint-only -Wall --top-module osd_top -GP=$* $(WAIVERS) -f $(RTL_F)

lint-slang-p%:
	@echo "slang P=$*"
	@slang --quiet -Werror --top osd_top -G P=$* -f $(RTL_F)

# -----------------------------------------------------------------------------
# Elaboration checks, both shipped builds
# -----------------------------------------------------------------------------
# Yosys checks the layout build, which takes about five minutes. The product
# build's netlist is eight times larger, so it is left to both linters, which
# elaborate it in full.
ELAB_P := $(LAYOUT_P)

elab:
	@mkdir -p $(BUILD)/elab
	@for p in $(ELAB_P); do \
	  echo "yosys elab P=$$p"; \
	  OSD_P=$$p OSD_FLIST=$(RTL_F) OSD_STAT=$(BUILD)/elab/stat_p$$p.txt yosys -q -l $(BUILD)/elab/elab_p$$p.log -c syn/elab.tcl > /dev/null \
	    || { tail -20 $(BUILD)/elab/elab_p$$p.log; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
TEST_TARGETS :=

-include dv/model/model.mk
-include dv/tb/tb.mk
-include $(wildcard dv/unit/*/unit.mk)
-include syn/syn.mk
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk

TEST_TARGETS += model-selftest

test: $(TEST_TARGETS)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Deliberate one-line test bugs from dv/mutants/mutants.tsv, each applied to a
# copy of the tree in build/mutants and run against its catching tests, with
# the equivalence proofs of the survivors that have one.
MUTANT_JOBS       ?= 4
MUTANT_PROOF_JOBS ?= 3
MUTANT_TEST       ?=

# The unmutated builds come first, so the copies find their objects in the
# cache. Under make -j the stage starts as soon as they exist.
MUTANT_BUILDS += $(TB_BUILD)/tb_p8/Vosd_tb_top

mutants: $(PYTHON) model-lib $(MUTANT_BUILDS)
	$(PYTHON) scripts/osd_mutants.py run --jobs $(MUTANT_JOBS) --proof-jobs $(MUTANT_PROOF_JOBS)

# One catching test: top:NAME[,NAME] runs top-level tests at P = 8, any other
# value is a make target of a unit testbench.
mutant-test:
ifeq ($(findstring top:,$(MUTANT_TEST)),top:)
	$(MAKE) tb-p8
	dv/tb/run_tests.sh $(BUILD)/tb_p8 $(subst $(comma), ,$(patsubst top:%,%,$(MUTANT_TEST)))
else
	$(MAKE) $(MUTANT_TEST)
endif

comma := ,

clean:
	rm -rf $(BUILD)
