# =============================================================================
# tb.mk : top-level testbench build and test targets
# =============================================================================

TB_DIR      := dv/tb
TB_BUILD    := build
TB_SEED     ?= 1
TB_JOBS     ?= $(or $(JOBS),4)
TB_VERILATOR ?= verilator

# design sources, package and interfaces first
TB_RTL_COMMON := rtl/common/osd_pkg.sv $(sort $(wildcard rtl/common/*_if.sv))
TB_RTL_ALL    := $(filter-out $(TB_RTL_COMMON),$(sort $(wildcard rtl/common/*.sv rtl/*/*.sv)))
TB_RTL_PKGS   := $(filter %_tables_pkg.sv,$(TB_RTL_ALL)) \
                 $(filter-out %_tables_pkg.sv,$(filter %_pkg.sv,$(TB_RTL_ALL)))
TB_RTL_UNITS  := $(TB_RTL_PKGS) $(filter-out %_pkg.sv,$(TB_RTL_ALL))
TB_RTL_LIST   ?= rtl/osd.f
TB_RTL        ?= $(if $(wildcard $(TB_RTL_LIST)),-f $(TB_RTL_LIST),$(TB_RTL_COMMON) $(TB_RTL_UNITS))
TB_SVA        ?= $(sort $(wildcard dv/sva/*.sv))

# reference model over DPI-C, the archive of model.mk when it is included
TB_MODEL_INC  ?= dv/model
TB_MODEL_SRCS ?= $(filter-out %_stats.c %_selftest.c %_knobs.c,$(sort $(wildcard dv/model/*.c)))

# stimulus knobs, compiled on their own and linked with the model
TB_KNOBS_OBJ  := $(TB_BUILD)/tb_knobs/osd_model_knobs.o

TB_MODEL_LIB  ?= $(or $(MODEL_LIB),$(TB_BUILD)/tb_model/libosd_tb_model.a)
TB_VL_ROOT    := $(shell $(TB_VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
TB_CFLAGS     ?= -O2 -fPIC -I$(TB_VL_ROOT)/include -I$(TB_VL_ROOT)/include/vltstd -I$(TB_MODEL_INC)

TB_SOURCES := $(TB_RTL) $(TB_SVA) $(TB_DIR)/osd_tb_pkg.sv $(TB_DIR)/osd_tb_top.sv
TB_DEPS    := $(filter-out -f,$(TB_RTL)) $(wildcard rtl/*/*.sv) $(TB_SVA) $(TB_DIR)/osd_tb_pkg.sv \
              $(TB_DIR)/osd_tb_top.sv $(wildcard $(TB_DIR)/*.svh) \
              $(TB_MODEL_INC)/osd_model_knobs.svh $(TB_MODEL_INC)/osd_model_dpi.svh

# The generated C++ of the full design is large. Splitting its functions keeps
# -O1 within minutes, and the run-once code stays at -O0.
TB_OPT      ?= -O1
TB_OPT_SLOW ?= -O0
TB_SPLIT    ?= 3000
TB_GROUPS   ?= 8

# Every test task carries a no_inline_task pragma, so the tests no longer
# form one coroutine of about 97,000 lines that compiles alone for 10 to 20
# minutes. Verilator flags such tasks IMPURE. They run only in the initial
# process, and Verilator 5.052 schedules what a suspendable process writes
# through the functions it calls, so the warning is switched off.
#
# Fixed file groups keep the generated files independent of the job count,
# so the mutant copies hit the compiler cache.
TB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
             --x-assign unique --x-initial unique \
             --top-module osd_tb_top +incdir+$(TB_DIR) +incdir+$(TB_MODEL_INC) \
             --output-split-cfuncs $(TB_SPLIT) --output-groups $(TB_GROUPS) \
             -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=$(TB_OPT_SLOW)"

# Under make -j the compiles of every build take their slots from the top
# make, unless TB_JOBS is given. A plain make runs TB_JOBS compiles.
TB_BUILD_JOBS = $(if $(and $(findstring jobserver,$(MAKEFLAGS)),$(filter file,$(origin TB_JOBS))),,--build-jobs $(TB_JOBS))

TEST_TARGETS += test-top

.PHONY: tb tb-p64 tb-p8 test-top test-top-p64 test-top-p8 test-acq test-penalty test-tracking \
        test-acq16 test-penalty16 test-tracking16 test-pdl-long

tb: tb-p64 tb-p8

tb-p64: $(TB_BUILD)/tb_p64/Vosd_tb_top
tb-p8: $(TB_BUILD)/tb_p8/Vosd_tb_top

# The model is C, so it is compiled apart from the C++ of the simulator. This
# rule serves only when model.mk is not included.
$(TB_BUILD)/tb_model/libosd_tb_model.a: $(TB_MODEL_SRCS) $(wildcard $(TB_MODEL_INC)/*.h)
	mkdir -p $(dir $@)
	rm -f $@
	for src in $(TB_MODEL_SRCS); do \
	  $(CC) $(TB_CFLAGS) -c $$src -o $(dir $@)$$(basename $$src .c).o || exit 1; \
	done
	ar rcs $@ $(dir $@)*.o

$(TB_KNOBS_OBJ): $(TB_MODEL_INC)/osd_model_knobs.c $(wildcard $(TB_MODEL_INC)/*.h)
	mkdir -p $(dir $@)
	$(CC) $(TB_CFLAGS) -std=gnu11 -c $< -o $@

$(TB_BUILD)/tb_p%/Vosd_tb_top: $(TB_DEPS) $(TB_MODEL_LIB) $(TB_KNOBS_OBJ)
	mkdir -p $(TB_BUILD)/tb_p$*
	+$(TB_VERILATOR) $(TB_VFLAGS) $(TB_BUILD_JOBS) -GP=$* -Mdir $(TB_BUILD)/tb_p$* \
	  $(TB_SOURCES) $(abspath $(TB_MODEL_LIB)) $(abspath $(TB_KNOBS_OBJ)) -LDFLAGS "-lm -lpthread" \
	  -o Vosd_tb_top

TB_RUN := PYTHON=$(abspath $(or $(PYTHON),/usr/bin/python3)) $(TB_DIR)/run_tests.sh

# Default list at both sizes. Each list starts as soon as its own build is
# done, and the two lists together run TB_JOBS tests.
TB_RUN_JOBS ?= $(shell echo $$(( ($(TB_JOBS) + 1) / 2 )))

test-top: test-list-p64 test-list-p8

test-list-p%: $(TB_BUILD)/tb_p%/Vosd_tb_top
	$(TB_RUN) -j $(TB_RUN_JOBS) -s $(TB_SEED) $(TB_BUILD)/tb_p$* $(TB_DIR)/tests.txt \
	  > $(TB_BUILD)/tb_p$*/summary.txt 2>&1; \
	status=$$?; cat $(TB_BUILD)/tb_p$*/summary.txt; exit $$status

test-top-p64: tb-p64
	$(TB_RUN) -j $(TB_JOBS) -s $(TB_SEED) $(TB_BUILD)/tb_p64 $(TB_DIR)/tests.txt

test-top-p8: tb-p8
	$(TB_RUN) -j $(TB_JOBS) -s $(TB_SEED) $(TB_BUILD)/tb_p8 $(TB_DIR)/tests.txt

# Layout configuration with the macro models of syn/models, built as the flow
# builds it. The models drive their read data to X while a macro is idle, and
# the X options of TB_VFLAGS turn that into a random value per seed, so a
# design that uses an idle read port fails the checkers.
TB_MACRO_MODELS := syn/models
TB_MACRO_FLAGS  := +define+OSD_RAM_MACROS -y $(TB_MACRO_MODELS)
TB_MACRO_LIST   := $(TB_DIR)/tests_macros.txt

TEST_TARGETS += test-macros-p8

.PHONY: tb-p8-macros tb-p64-macros test-macros-p8 test-macros-p64

tb-p8-macros: $(TB_BUILD)/tb_macros_p8/Vosd_tb_top
tb-p64-macros: $(TB_BUILD)/tb_macros_p64/Vosd_tb_top

$(TB_BUILD)/tb_macros_p%/Vosd_tb_top: $(TB_DEPS) $(wildcard $(TB_MACRO_MODELS)/*.v) $(TB_MODEL_LIB) \
                                      $(TB_KNOBS_OBJ)
	mkdir -p $(TB_BUILD)/tb_macros_p$*
	+$(TB_VERILATOR) $(TB_VFLAGS) $(TB_MACRO_FLAGS) $(TB_BUILD_JOBS) -GP=$* -Mdir $(TB_BUILD)/tb_macros_p$* \
	  $(TB_SOURCES) $(abspath $(TB_MODEL_LIB)) $(abspath $(TB_KNOBS_OBJ)) -LDFLAGS "-lm -lpthread" \
	  -o Vosd_tb_top

test-macros-p8: tb-p8-macros
	$(TB_RUN) -j $(TB_RUN_JOBS) -s $(TB_SEED) $(TB_BUILD)/tb_macros_p8 $(TB_MACRO_LIST) \
	  > $(TB_BUILD)/tb_macros_p8/summary.txt 2>&1; \
	status=$$?; cat $(TB_BUILD)/tb_macros_p8/summary.txt; exit $$status

# product size, by hand only
test-macros-p64: tb-p64-macros
	$(TB_RUN) -j $(TB_JOBS) -s $(TB_SEED) $(TB_BUILD)/tb_macros_p64 $(TB_MACRO_LIST)

# long target runs, kept out of the default list
test-acq: tb-p64
	$(TB_RUN) -s $(TB_SEED) $(TB_BUILD)/tb_p64 acquisition

test-penalty: tb-p64 $(if $(PYTHON),$(PYTHON))
	$(TB_RUN) -s $(TB_SEED) $(TB_BUILD)/tb_p64 penalty

test-tracking: tb-p64
	$(TB_RUN) -s $(TB_SEED) $(TB_BUILD)/tb_p64 tracking

test-acq16: tb-p64
	$(TB_RUN) -s $(TB_SEED) $(TB_BUILD)/tb_p64 acquisition16

test-penalty16: tb-p64 $(if $(PYTHON),$(PYTHON))
	$(TB_RUN) -s $(TB_SEED) $(TB_BUILD)/tb_p64 penalty16

test-tracking16: tb-p64
	$(TB_RUN) -s $(TB_SEED) $(TB_BUILD)/tb_p64 tracking16

# long bursts at 3 dB PDL, both formats, with and without rotation, at the
# tracking points and at high Es/N0, with dd_enable low at 20 dB
test-pdl-long: tb-p64
	$(TB_RUN) -j 2 -s $(TB_SEED) $(TB_BUILD)/tb_p64 pdl_long16_high_rot pdl_long_cma pdl_long16_cma \
	  pdl_long pdl_long_rot pdl_long_high pdl_long16 pdl_long16_rot

# monitor estimates over 200 bursts at both sizes
.PHONY: test-monitor
test-monitor: tb-p64 tb-p8
	$(TB_RUN) -s $(TB_SEED) $(TB_BUILD)/tb_p64 monitor_long
	$(TB_RUN) -s $(TB_SEED) $(TB_BUILD)/tb_p8 monitor_long
