# =============================================================================
# syn.mk : synthesis, timing and layout targets
# =============================================================================

SYN_DIR     := $(BUILD)/syn
SYN_LIB_DIR := $(SYN_DIR)/lib
ASAP7_DIR    = $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS   = $(ASAP7_DIR)/lib/NLDM
SYN_PERIOD  := 2500
SYN_PATHS   := 20

SYN_UNITS   := osd_frontend osd_burst_seq osd_timing osd_stokes osd_freq osd_mimo \
               osd_tap_update osd_carrier osd_demapper osd_monitor osd_regfile
SYN_MACROS  := fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 \
               fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64
SYN_STD     := AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120 \
               INVBUF_RVT_SS_nldm_220122
SYN_SEQ     := SEQ_RVT_SS_nldm_220123

.PHONY: synth synth-p8 syn-units syn-hier syn-module syn-share-check pnr pnr-report syn-libs

# -----------------------------------------------------------------------------
# Slow-corner libraries, unpacked once
# -----------------------------------------------------------------------------
$(SYN_LIB_DIR)/.done:
	@mkdir -p $(SYN_LIB_DIR)
	@for l in $(SYN_STD); do gunzip -c $(ASAP7_LIBS)/asap7sc7p5t_$$l.lib.gz > $(SYN_LIB_DIR)/$$l.lib; done
	@cp $(ASAP7_LIBS)/asap7sc7p5t_$(SYN_SEQ).lib $(SYN_LIB_DIR)/$(SYN_SEQ).lib
	@touch $@

syn-libs: $(SYN_LIB_DIR)/.done

SYN_ENV = OSD_FLIST=$(RTL_F) \
          OSD_LIBS="$(foreach l,$(SYN_STD) $(SYN_SEQ),$(abspath $(SYN_LIB_DIR))/$(l).lib)" \
          OSD_DFF_LIB=$(abspath $(SYN_LIB_DIR))/$(SYN_SEQ).lib \
          OSD_MACRO_LIBS="$(foreach m,$(SYN_MACROS),$(ASAP7_LIBS)/$(m).lib)" \
          OSD_PERIOD=$(SYN_PERIOD) OSD_PATHS=$(SYN_PATHS) OSD_SDC=syn/constraint.sdc

# $(1) P, $(2) output folder, $(3) non-empty to skip proc_prune
define syn_run
	@mkdir -p $(2)
	@echo "yosys osd_top P=$(1)"
	@$(SYN_ENV) OSD_TOP=osd_top OSD_P=$(1) OSD_OUT=$(2) OSD_PROC_NOPRUNE=$(3) \
	  yosys -q -l $(2)/yosys.log -c syn/osd_synth.tcl > /dev/null \
	  || { tail -20 $(2)/yosys.log; exit 1; }
	@echo "sta osd_top P=$(1)"
	@$(SYN_ENV) OSD_TOP=osd_top OSD_OUT=$(2) OSD_NETLIST=$(2)/netlist.v \
	  sta -no_init -exit syn/osd_sta.tcl > $(2)/sta.log 2>&1 \
	  || { tail -20 $(2)/sta.log; exit 1; }
	@grep -E "cells$$|Chip area for top" $(2)/stat.txt | tail -2
	@cat $(2)/summary.txt
endef

# -----------------------------------------------------------------------------
# Full-size synthesis, unit by unit, and bottom-up timing
# -----------------------------------------------------------------------------
# osd_top is elaborated once without process lowering and each unit is
# written out with its submodules. Each unit is then mapped module by module
# in its own run, under a memory cap and a time limit, and timed bottom-up by
# osd_sta_tree.py. Every module below the unit is timed alone with its own
# submodules as timing models, and leaves its model for the level above. The
# unit is timed with the SDC on its ports and leaves its model for osd_top,
# whose glue is mapped around the units and timed with their models.
# OpenSTA runs under the same memory cap. It expands every instance, so a
# unit of millions of cells cannot be timed whole under the cap.
# SYN_FAST=1 maps with the short ABC script. Results go to build/syn/top_p64.
SYNTH_P       ?= $(PRODUCT_P)
SYNTH_UNITS   ?= $(SYN_UNITS)
SYNTH_MEM_KB  ?= 7000000
SYNTH_TIMEOUT ?= 7200
SYNTH_DIR      = $(SYN_DIR)/top_p$(SYNTH_P)
SYNTH_SPLIT    = $(SYNTH_DIR)/split

# peak memory from the closing line of a Yosys log
syn_peak = $$(grep -o '[0-9.]* MB peak' $(1) | tail -1)

$(SYNTH_SPLIT)/osd_top.il:
	@mkdir -p $(SYNTH_SPLIT)
	@echo "split osd_top P=$(SYNTH_P)"
	@start=$$(date +%s); \
	( ulimit -v $(SYNTH_MEM_KB); $(SYN_ENV) OSD_P=$(SYNTH_P) OSD_OUT=$(SYNTH_SPLIT) \
	   OSD_UNITS="$(SYN_UNITS)" timeout $(SYNTH_TIMEOUT) nice -n 10 \
	   yosys -q -l $(SYNTH_SPLIT)/yosys.log -c syn/osd_split.tcl > /dev/null 2>&1 ); rc=$$?; \
	  echo "exit $$rc after $$(( $$(date +%s) - start )) s $(call syn_peak,$(SYNTH_SPLIT)/yosys.log)" \
	    | tee $(SYNTH_SPLIT)/status.txt; \
	  [ $$rc -eq 0 ] || { echo "split exit $$rc: $$(tail -1 $(SYNTH_SPLIT)/yosys.log)"; rm -f $@; exit 1; }

# With SYNTH_WRAP=1 each unit is elaborated on its own through its flat-port
# wrapper (syn/osd_pnr_<name>.sv) instead of being cut from osd_top. That
# needs far less memory, but the whole design is then not timed, because the
# wrapper ports do not match the units' ports in osd_top.
SYNTH_WRAP    ?=
SYNTH_DEPS     = $(if $(SYNTH_WRAP),$(SYNTH_DIR)/wrap.f,$(SYNTH_SPLIT)/osd_top.il)

$(SYNTH_DIR)/wrap.f: $(RTL_F)
	@mkdir -p $(SYNTH_DIR)
	@cp $(RTL_F) $@
	@ls syn/osd_pnr_*.sv >> $@

synth: $(SYN_LIB_DIR)/.done $(SYNTH_DEPS)
	@failed=""; for u in $(SYNTH_UNITS); do \
	  out=$(SYNTH_DIR)/$$u; mkdir -p $$out; rm -f $$out/netlist.v $$out/$$u.lib $$out/$$u.alias; start=$$(date +%s); \
	  if [ -n "$(SYNTH_WRAP)" ]; then \
	    top=osd_pnr_$${u#osd_}; src="OSD_FLIST=$(SYNTH_DIR)/wrap.f OSD_PROC_NOPRUNE=1"; \
	  else \
	    top=$$u; src="OSD_UNIT=$$u OSD_RTLIL=$(SYNTH_SPLIT)/$$u.il"; \
	  fi; \
	  ( ulimit -v $(SYNTH_MEM_KB); $(SYN_ENV) env $$src OSD_TOP=$$top OSD_P=$(SYNTH_P) OSD_OUT=$$out \
	    OSD_HIER=1 OSD_ABC_FAST=$(SYN_FAST) OSD_FLATTEN_BELOW=$(SYN_FLATTEN_BELOW) \
	    timeout $(SYNTH_TIMEOUT) nice -n 10 yosys -q -l $$out/yosys.log -c syn/osd_synth.tcl > /dev/null 2>&1 ); \
	  rc=$$?; echo "exit $$rc after $$(( $$(date +%s) - start )) s $(call syn_peak,$$out/yosys.log)" > $$out/status.txt; \
	  if [ $$rc -ne 0 ]; then \
	    rm -f $$out/netlist.v; failed="$$failed $$u"; \
	    echo "$$u no netlist, exit $$rc after $$(( $$(date +%s) - start )) s: $$(tail -1 $$out/yosys.log)"; \
	    continue; \
	  fi; \
	  line=$$( ulimit -v $(SYNTH_MEM_KB); $(SYN_ENV) nice -n 10 python3 scripts/osd_sta_tree.py \
	    --netlist $$out/netlist.v --top $$top --out $$out --timeout $(SYNTH_TIMEOUT) ) || failed="$$failed $$u"; \
	  echo "$$u $$(grep -E 'cells$$' $$out/stat.txt | tail -1 | awk '{print $$1}') cells" \
	    "area $$(grep 'Chip area' $$out/stat.txt | tail -1 | awk '{print $$NF}'), $${line#$$top }"; \
	done; \
	[ -z "$$failed" ] || { echo "failed:$$failed"; exit 1; }
	@[ -z "$(SYNTH_WRAP)" ] || { echo "whole design not timed with SYNTH_WRAP"; exit 1; }
	@missing=""; for u in $(SYN_UNITS); do [ -f $(SYNTH_DIR)/$$u/$$u.lib ] || missing="$$missing $$u"; done; \
	if [ -n "$$missing" ]; then echo "osd_top not timed, no timing model of:$$missing"; exit 1; fi
	@$(SYN_ENV) OSD_OUT=$(SYNTH_DIR) OSD_RTLIL=$(SYNTH_SPLIT)/osd_top.il OSD_UNITS="$(SYN_UNITS)" \
	  yosys -q -l $(SYNTH_DIR)/join.log -c syn/osd_join.tcl > /dev/null 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/join.log; exit 1; }
	@( ulimit -v $(SYNTH_MEM_KB); $(SYN_ENV) nice -n 10 python3 scripts/osd_sta_tree.py \
	  --netlist $(SYNTH_DIR)/osd_top.v --top osd_top --out $(SYNTH_DIR) --timeout $(SYNTH_TIMEOUT) \
	  --models $(foreach u,$(SYN_UNITS),$(abspath $(SYNTH_DIR)/$(u)/$(u))) )

# -----------------------------------------------------------------------------
# Shared instance modules
# -----------------------------------------------------------------------------
# A module is read with and without instance caching, flattened both times and
# proved equal, for example osd_freq_nco with its lanes
# (SYN_SHARE_PARAMS="-G P=8" for a short run). Results go to build/syn/share.
SYN_SHARE_TOP    ?= osd_freq_nco
SYN_SHARE_PARAMS ?=

syn-share-check:
	@out=$(SYN_DIR)/share/$(SYN_SHARE_TOP); mkdir -p $$out; \
	OSD_FLIST=$(RTL_F) OSD_TOP=$(SYN_SHARE_TOP) OSD_PARAMS="$(SYN_SHARE_PARAMS)" OSD_OUT=$$out \
	  nice -n 10 yosys -q -l $$out/yosys.log -c syn/osd_share_check.tcl > /dev/null 2>&1 \
	  || { tail -5 $$out/yosys.log; exit 1; }; \
	grep "osd_share_check:" $$out/yosys.log; grep -E "cells$$" $$out/stat_gold.txt $$out/stat_gate.txt; \
	grep -E "proven|Equivalence" $$out/status.txt

# -----------------------------------------------------------------------------
# Layout-size synthesis and per-unit timing
# -----------------------------------------------------------------------------
$(SYN_DIR)/p$(LAYOUT_P)/netlist.v: $(SYN_LIB_DIR)/.done $(filter %.sv %.v,$(shell cat $(RTL_F) 2>/dev/null))
	$(call syn_run,$(LAYOUT_P),$(SYN_DIR)/p$(LAYOUT_P))

synth-p8: $(SYN_DIR)/p$(LAYOUT_P)/netlist.v

# Each unit is cut out of osd_top and synthesized on its own, one at a time,
# under a memory cap and a time limit. A unit that fails or runs out of time
# is reported and the loop goes on. SYN_FAST=1 maps with a short ABC script,
# and SYN_P=64 cuts the units out of the product build. syn-units flattens
# each unit, and syn-hier maps each of its modules apart and times the unit
# from the hierarchical netlist. SYN_FLATTEN_BELOW=1 keeps only the direct
# submodules of the unit in syn-hier.
SYN_P             ?= $(LAYOUT_P)
SYN_MEM_KB        ?= 8000000
SYN_TIMEOUT       ?= 5400
SYN_FAST          ?=
SYN_FLATTEN_BELOW ?=
SYN_NOPRUNE       ?= $(if $(filter $(PRODUCT_P),$(SYN_P)),1)
SYN_RUN_UNITS     ?= $(SYN_UNITS)

# $(1) output folder, $(2) non-empty for the hierarchical flow
define syn_units_run
	@for u in $(SYN_RUN_UNITS); do \
	  out=$(1)/$$u; mkdir -p $$out; start=$$(date +%s); \
	  if ( ulimit -v $(SYN_MEM_KB); $(SYN_ENV) OSD_TOP=$$u OSD_UNIT=$$u OSD_P=$(SYN_P) \
	       OSD_OUT=$$out OSD_ABC_FAST=$(SYN_FAST) OSD_PROC_NOPRUNE=$(SYN_NOPRUNE) OSD_HIER=$(2) \
	       OSD_FLATTEN_BELOW=$(SYN_FLATTEN_BELOW) \
	       timeout $(SYN_TIMEOUT) yosys -q -l $$out/yosys.log -c syn/osd_synth.tcl > /dev/null 2>&1 ) \
	     && $(SYN_ENV) OSD_TOP=$$u OSD_OUT=$$out OSD_NETLIST=$$out/netlist.v \
	       sta -no_init -exit syn/osd_sta.tcl > $$out/sta.log 2>&1; then \
	    echo "$$u $$(grep -E 'cells$$' $$out/stat.txt | tail -1 | awk '{print $$1}') cells" \
	      "area $$(grep 'Chip area' $$out/stat.txt | tail -1 | awk '{print $$NF}')" \
	      "$$(grep -E '^(wns|hold_wns)' $$out/summary.txt | tr '\n' ' ')$$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "$$u no result after $$(( $$(date +%s) - start )) s: $$(tail -1 $$out/yosys.log)"; \
	  fi; \
	done
endef

syn-units: $(SYN_LIB_DIR)/.done
	$(call syn_units_run,$(SYN_DIR)/units_p$(SYN_P))

syn-hier: $(SYN_LIB_DIR)/.done
	$(call syn_units_run,$(SYN_DIR)/hier_p$(SYN_P),1)

# -----------------------------------------------------------------------------
# Layout, one block at a time
# -----------------------------------------------------------------------------
# The flow synthesizes each block itself from syn/config.mk, one run after the
# other under a memory cap and a time limit. A block that fails is reported
# and the loop goes on. The block list and the lane blocks of each split unit
# are read from config.mk. A lane block's run ends with generate_abstract,
# which writes the LEF and timing models that its unit places. Results go to
# build/syn/pnr.
PNR_MEM_KB  ?= 14000000
PNR_TIMEOUT ?= 10800
PNR_CORES   ?= 4
PNR_STAGE   ?= finish
PNR_DIR     := $(SYN_DIR)/pnr
PNR_FLOW     = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
               WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$(PNR_CORES)

# value of a config.mk variable, empty when the flow cannot be read
pnr_config = $(shell $(PNR_FLOW) -s --no-print-directory print-$(1) 2>/dev/null | sed -n 's/^$(1)://p')

PNR_BLOCKS   = $(call pnr_config,OSD_PNR_BLOCKS)
PNR_LANES    = $(call pnr_config,OSD_PNR_LANE_BLOCKS)
PNR_UNITS   ?= $(PNR_BLOCKS)

pnr:
	@mkdir -p $(PNR_DIR)
	@blocks="$(strip $(PNR_UNITS))"; lanes="$(strip $(PNR_LANES))"; \
	[ -n "$$blocks" ] && [ -n "$$lanes" ] || { echo "no block list from syn/config.mk"; exit 1; }; \
	for u in $$blocks; do \
	  goal=$(PNR_STAGE); \
	  case " $$lanes " in *" $$u "*) [ "$(PNR_STAGE)" != finish ] || goal="finish generate_abstract";; esac; \
	  start=$$(date +%s); echo "pnr $$u"; \
	  ( ulimit -v $(PNR_MEM_KB); OSD_PNR_UNIT=$$u timeout $(PNR_TIMEOUT) \
	    nice -n 10 $(PNR_FLOW) $$goal > $(PNR_DIR)/$$u.log 2>&1 ); rc=$$?; \
	  echo "pnr $$u exit $$rc after $$(( $$(date +%s) - start )) s"; \
	done; \
	python3 scripts/osd_pnr_report.py $(PNR_DIR) --lanes "$$lanes" $$blocks

pnr-report:
	@blocks="$(strip $(PNR_UNITS))"; lanes="$(strip $(PNR_LANES))"; \
	[ -n "$$blocks" ] && [ -n "$$lanes" ] || { echo "no block list from syn/config.mk"; exit 1; }; \
	python3 scripts/osd_pnr_report.py $(PNR_DIR) --lanes "$$lanes" $$blocks


# -----------------------------------------------------------------------------
# Netlist test of the register file at P = 8
# -----------------------------------------------------------------------------
# The flow's synthesized netlist (NETLIST_STAGE=1_2_yosys) or routed netlist
# (NETLIST_STAGE=6_final) is simulated from X with the cell models of the
# platform and the RAM models of syn/models.
NETLIST_UNIT  := osd_regfile
NETLIST_TOP   := osd_pnr_regfile
NETLIST_STAGE ?= 1_2_yosys
NETLIST_FILE   = $(PNR_DIR)/results/asap7/$(NETLIST_TOP)/base/$(NETLIST_STAGE).v
NETLIST_DIR   := $(BUILD)/netlist
NETLIST_CELLS  = $(addprefix $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_, \
                 AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
                 SIMPLE_RVT_TT_201020.v SEQ_RVT_TT_220101.v)

.PHONY: netlist-test

$(PNR_DIR)/results/asap7/$(NETLIST_TOP)/base/1_2_yosys.v:
	@mkdir -p $(PNR_DIR)
	( ulimit -v $(PNR_MEM_KB); OSD_PNR_UNIT=$(NETLIST_UNIT) nice -n 10 $(PNR_FLOW) synth \
	  > $(PNR_DIR)/$(NETLIST_UNIT)_synth.log 2>&1 ) || { tail -20 $(PNR_DIR)/$(NETLIST_UNIT)_synth.log; exit 1; }

netlist-test: $(NETLIST_FILE)
	@mkdir -p $(NETLIST_DIR)
	@echo "iverilog $(NETLIST_TOP) $(NETLIST_STAGE)"
	@iverilog -g2012 -o $(NETLIST_DIR)/$(NETLIST_UNIT)_$(NETLIST_STAGE).vvp -y syn/models \
	  rtl/common/osd_pkg.sv $(NETLIST_CELLS) $(NETLIST_FILE) dv/netlist/$(NETLIST_UNIT)_netlist_tb.sv \
	  > $(NETLIST_DIR)/$(NETLIST_UNIT)_$(NETLIST_STAGE)_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(NETLIST_DIR)/$(NETLIST_UNIT)_$(NETLIST_STAGE)_build.log | tail -20; exit 1; }
	@vvp -n $(NETLIST_DIR)/$(NETLIST_UNIT)_$(NETLIST_STAGE).vvp > $(NETLIST_DIR)/$(NETLIST_UNIT)_$(NETLIST_STAGE).log 2>&1; \
	  grep -E "^(ERROR|PASS|FAIL)" $(NETLIST_DIR)/$(NETLIST_UNIT)_$(NETLIST_STAGE).log | tail -20; \
	  grep -q "^PASS" $(NETLIST_DIR)/$(NETLIST_UNIT)_$(NETLIST_STAGE).log

# One module with flat ports as its own top, for example a unit's estimator
# (SYN_MODULE=osd_timing_clock). Results go to build/syn/module_p8/<module>.
SYN_MODULE ?= osd_timing_clock

syn-module: $(SYN_LIB_DIR)/.done
	@out=$(SYN_DIR)/module_p$(LAYOUT_P)/$(SYN_MODULE); mkdir -p $$out; \
	( ulimit -v $(SYN_MEM_KB); $(SYN_ENV) OSD_TOP=$(SYN_MODULE) OSD_P=$(LAYOUT_P) OSD_OUT=$$out \
	  OSD_ABC_FAST=$(SYN_FAST) yosys -q -l $$out/yosys.log -c syn/osd_synth.tcl > /dev/null 2>&1 ) \
	  || { tail -5 $$out/yosys.log; exit 1; }; \
	$(SYN_ENV) OSD_TOP=$(SYN_MODULE) OSD_OUT=$$out OSD_NETLIST=$$out/netlist.v \
	  sta -no_init -exit syn/osd_sta.tcl > $$out/sta.log 2>&1 || { tail -5 $$out/sta.log; exit 1; }; \
	grep -E 'cells$$|Chip area' $$out/stat.txt | tail -2; cat $$out/summary.txt
