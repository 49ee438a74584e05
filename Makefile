SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci

BUILD ?= build
BUILDS := x1 x2
JOBS ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

# Verilator's C++ builds go through ccache where it is installed. The runtime library and every file that a
# mutant leaves unchanged are then compiled once per clean build, and the mutant copies share the cache.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# Line, branch and cover-property coverage is compiled into every Verilator model of the tests, and each run
# writes its own data file for make coverage. COVERAGE=0 builds the models without it.
COVERAGE ?= 1
COVERAGE_DAT := $(abspath $(BUILD))/coverage/dat
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
coverage_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVERAGE_DAT)/$(1).dat)
# The unit testbenches take it from the command line of the CI jobs only, so the mutant copies, which call the
# same rules, build without it.
unit_coverage = $(if $(filter 1,$(COVERAGE)),UNIT_COVERAGE_FLAGS="$(COVERAGE_FLAGS)" UNIT_COVERAGE_DAT=$(COVERAGE_DAT))

RTL_SOURCES := $(shell find rtl -name '*.sv')
DV_SOURCES := $(shell find dv -name '*.sv' 2>/dev/null)

.PHONY: synth sta pnr
# Full-size synthesis and timing in the stock flow, outside CI. SYNTH_BUILD selects the build (x2 or x1).
SYNTH_BUILD ?= x2
SYNTH_LANES = $(if $(filter x1,$(SYNTH_BUILD)),1,2)
SYNTH_WORK ?= $(CURDIR)/$(BUILD)/synth
FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk LUD_ROOT=$(CURDIR)
SYNTH_FLOW = $(FLOW) WORK_HOME=$(SYNTH_WORK) LUD_BUILD=$(SYNTH_BUILD) LUD_LANES=$(SYNTH_LANES)
SYNTH_NETLIST = $(SYNTH_WORK)/results/asap7/lud_top_$(SYNTH_BUILD)/base/1_2_yosys.v
STA_LOG = $(CURDIR)/$(BUILD)/sta_$(SYNTH_BUILD).log

synth:
	@mkdir -p $(SYNTH_WORK)
	$(SYNTH_FLOW) synth

# Times the synthesized netlist at the slow corner before placement, prints the worst slack per clock, the
# failing endpoints by unit, the cells by unit and the 20 worst paths of each clock.
sta:
	@test -s $(SYNTH_NETLIST) || { echo "FAIL: no netlist at $(SYNTH_NETLIST), run make synth first"; exit 1; }
	@STA_LIBS="$$($(SYNTH_FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  STA_NETLIST=$(SYNTH_NETLIST) STA_TOP=lud_top STA_SDC=$(CURDIR)/syn/constraint.sdc \
	  sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(STA_LOG)
	@scripts/sta_check.sh $(STA_LOG)

# Layout of the x2 build one unit at a time, outside CI. PNR_UNIT names the units, or the submodules of a
# unit past 40,000 cells, without the lud_ prefix, and they are laid out one after another. lane is taken
# with one lane, and dma, pbuf and epsch as their submodules.
PNR_WORK ?= $(CURDIR)/$(BUILD)/pnr
PNR_CORES ?= 3
PNR_DMA := dma_axi_rd dma_axi_wr dma_done dma_error dma_in dma_iso_end dma_out dma_report dma_ring dma_sctx
PNR_PBUF := pbuf_alloc pbuf_banks pbuf_wport pbuf_rport pbuf_inq pbuf_outq pbuf_poison
PNR_EPSCH := arb_rr epsch_stream_position epsch_stream_seq epsch_stream_table
PNR_UNITS := pmu lfc ltssm hs csr prot ltx lrx lane $(PNR_DMA) $(PNR_PBUF) $(PNR_EPSCH)
PNR_ONE_LANE := lane
PNR_UNIT ?= $(PNR_UNITS)

pnr:
	@status=0; for unit in $(PNR_UNIT); do \
	  lanes=$$(if echo " $(PNR_ONE_LANE) " | grep -q " $$unit "; then echo 1; else echo 2; fi); \
	  nick=lud_$$unit; \
	  echo "== pnr $$unit (LANES=$$lanes)"; \
	  $(FLOW) WORK_HOME=$(PNR_WORK) LUD_BUILD=x2 LUD_LANES=$$lanes LUD_UNIT=$$unit NUM_CORES=$(PNR_CORES) finish || status=1; \
	  scripts/pnr_check.sh $(PNR_WORK)/reports/asap7/$$nick/base $(PNR_WORK)/logs/asap7/$$nick/base || status=1; \
	done; exit $$status

# Simulation of the make synth netlist in Icarus, outside CI: the platform's cell models where the flow
# installs them, the project's own models of the fakeram and fakeregfile macros (dv/netlist), every
# flop from X. A short bench first checks every control output after reset, then the testbench runs
# NETLIST_TESTS. The IN tests read the transmit account from inside the units, which synthesis does not
# keep, so the bulk run is OUT.
.PHONY: netlist-test
NETLIST_BUILD := $(BUILD)/netlist
NETLIST_TESTS ?= test_power_on test_bulk_out_short
NETLIST_TIMEOUT ?= 14400
STDCELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_BIN := $(NETLIST_BUILD)/lud_tb_top.vvp
NETLIST_RESET_BIN := $(NETLIST_BUILD)/lud_netlist_reset_tb.vvp
NETLIST_MACRO_MODELS = $(wildcard dv/netlist/fake*.v)
NETLIST_MODELS = $(NETLIST_MACRO_MODELS) $(STDCELL_MODELS)/*RVT*.v $(STDCELL_MODELS)/empty.v
# Verilator updates the primitive tables of the platform's sequential models in the active region, so a flop
# fed from another flop can take that flop's new value. The Verilator models take the project's own models
# of those cells instead (dv/netlist/lud_netlist_seq_cells.v) and the platform's combinational ones.
NETLIST_VERILATOR_MODELS = $(NETLIST_MACRO_MODELS) dv/netlist/lud_netlist_seq_cells.v \
  $(filter-out $(wildcard $(STDCELL_MODELS)/*SEQ*),$(wildcard $(STDCELL_MODELS)/*RVT*.v)) $(STDCELL_MODELS)/empty.v

netlist-test:
	@test -s $(SYNTH_NETLIST) || $(MAKE) --no-print-directory synth
	@test -s $(SYNTH_NETLIST) || { echo "FAIL: no netlist at $(SYNTH_NETLIST)"; exit 1; }
	@ls $(STDCELL_MODELS)/*RVT*.v $(STDCELL_MODELS)/empty.v > /dev/null || \
	  { echo "FAIL: no cell models in $(STDCELL_MODELS)"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)
	@start=$$(date +%s); $(IVERILOG) -g2012 -s lud_netlist_reset_tb -o $(NETLIST_RESET_BIN) \
	  rtl/common/lud_pkg.sv dv/netlist/lud_netlist_reset_tb.sv $(NETLIST_MODELS) $(SYNTH_NETLIST) \
	  > $(NETLIST_BUILD)/reset_build.log 2>&1 || \
	  { echo "FAIL: reset bench build, $(NETLIST_BUILD)/reset_build.log"; exit 1; }; \
	  log=$(NETLIST_BUILD)/reset.log; timeout --kill-after=30 $(NETLIST_TIMEOUT) $(VVP) -n $(NETLIST_RESET_BIN) \
	  > $$log 2>&1 < /dev/null; code=$$?; seconds=$$(($$(date +%s) - start)); \
	  if [ $$code -eq 0 ] && grep -q "^PASS lud_netlist_reset" $$log; then \
	  echo "PASS netlist reset ($$seconds s with its build)"; \
	  else echo "FAIL netlist reset (exit $$code, $$seconds s, $$log)"; exit 1; fi
	@start=$$(date +%s); $(IVERILOG) -g2012 -DLUD_TB_NETLIST -Idv/tb -Idv/tests -s lud_tb_top \
	  -Plud_tb_top.LANES=2 -o $(NETLIST_BIN) $(DV_TB_FILES) $(NETLIST_MODELS) $(SYNTH_NETLIST) \
	  > $(NETLIST_BUILD)/build.log 2>&1 || \
	  { echo "FAIL: netlist build, $(NETLIST_BUILD)/build.log"; exit 1; }; \
	  echo "netlist model built in $$(($$(date +%s) - start)) s"
	@failed=0; for test in $(NETLIST_TESTS); do \
	  start=$$(date +%s); log=$(NETLIST_BUILD)/$$test.log; \
	  timeout --kill-after=30 $(NETLIST_TIMEOUT) $(VVP) -n $(NETLIST_BIN) +TEST=$$test +SEED=$(DV_SEED) \
	    > $$log 2>&1 < /dev/null; code=$$?; seconds=$$(($$(date +%s) - start)); \
	  if [ $$code -eq 0 ] && grep -q "^PASS $$test " $$log; then echo "PASS netlist $$test ($$seconds s)"; \
	  else echo "FAIL netlist $$test (exit $$code, $$seconds s, $$log)"; failed=1; fi; \
	done; exit $$failed

# The same netlist and cell models in Verilator, outside CI, for the top-level runs that Icarus takes hours
# over. Verilator reads the cells' primitive tables but not their specify blocks, which a zero-delay run does
# not need, and every flop, latch and macro word starts at a random value.
.PHONY: netlist-test-verilator
NETLIST_VERILATOR_BUILD := $(BUILD)/netlist_verilator
NETLIST_VERILATOR_BIN := $(NETLIST_VERILATOR_BUILD)/obj/Vlud_tb_top
NETLIST_VERILATOR_TESTS ?= $(NETLIST_TESTS)

netlist-test-verilator:
	@test -s $(SYNTH_NETLIST) || { echo "FAIL: no netlist at $(SYNTH_NETLIST), run make synth first"; exit 1; }
	@ls $(STDCELL_MODELS)/*RVT*.v $(STDCELL_MODELS)/empty.v > /dev/null || \
	  { echo "FAIL: no cell models in $(STDCELL_MODELS)"; exit 1; }
	@mkdir -p $(NETLIST_VERILATOR_BUILD)
	@start=$$(date +%s); $(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique \
	  -j $(DV_JOBS) -MAKEFLAGS "OPT_FAST=$(DV_CXX_OPT) OPT_SLOW=$(DV_CXX_OPT_SLOW)" --timescale 1ns/1ps \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE -Wno-SPECIFYIGN --flatten dv/netlist/lud_netlist_cells.vlt \
	  +define+LUD_TB_NETLIST -Idv/tb -Idv/tests \
	  $(DV_TB_FILES) $(NETLIST_VERILATOR_MODELS) $(SYNTH_NETLIST) --top-module lud_tb_top \
	  -Mdir $(NETLIST_VERILATOR_BUILD)/obj -o Vlud_tb_top \
	  > $(NETLIST_VERILATOR_BUILD)/build.log 2>&1 || \
	  { echo "FAIL: netlist model build, $(NETLIST_VERILATOR_BUILD)/build.log"; exit 1; }; \
	  echo "netlist model built in $$(($$(date +%s) - start)) s"
	@failed=0; for test in $(NETLIST_VERILATOR_TESTS); do \
	  start=$$(date +%s); log=$(NETLIST_VERILATOR_BUILD)/$$test.log; \
	  timeout --kill-after=30 $(NETLIST_TIMEOUT) $(NETLIST_VERILATOR_BIN) +TEST=$$test +SEED=$(DV_SEED) \
	    +verilator+seed+$(DV_SEED) +verilator+rand+reset+2 > $$log 2>&1 < /dev/null; code=$$?; \
	  seconds=$$(($$(date +%s) - start)); \
	  if [ $$code -eq 0 ] && grep -q "^PASS $$test " $$log; then echo "PASS netlist verilator $$test ($$seconds s)"; \
	  else echo "FAIL netlist verilator $$test (exit $$code, $$seconds s, $$log)"; failed=1; fi; \
	done; exit $$failed

# The top-level tests of the x1 build with one unit's synthesized netlist in place of its RTL, the rest RTL,
# in Verilator from random flop values on UNIT_NETLIST_SEEDS, outside CI. Each unit is synthesized alone
# through the stock flow when its netlist is missing or older than its RTL. NETLIST_UNIT names the units.
.PHONY: unit-netlist-test
UNIT_NETLIST_UNITS := lane ltssm lfc ltx lrx prot hs epsch pbuf dma pmu csr
NETLIST_UNIT ?= $(UNIT_NETLIST_UNITS)
UNIT_NETLIST_SEEDS ?= 1 2
UNIT_NETLIST_TIMEOUT ?= 3600
UNIT_NETLIST_BUILD := $(abspath $(BUILD))/unit_netlist
UNIT_NETLIST_SYNTH := $(UNIT_NETLIST_BUILD)/synth

unit-netlist-test:
	@ls $(STDCELL_MODELS)/*RVT*.v $(STDCELL_MODELS)/empty.v > /dev/null || \
	  { echo "FAIL: no cell models in $(STDCELL_MODELS)"; exit 1; }
	@mkdir -p $(UNIT_NETLIST_SYNTH)
	@UNIT_NETLIST_FLOW="$(FLOW) WORK_HOME=$(UNIT_NETLIST_SYNTH) LUD_BUILD=x1 LUD_LANES=1" \
	  UNIT_NETLIST_BUILD=$(UNIT_NETLIST_BUILD) UNIT_NETLIST_SYNTH=$(UNIT_NETLIST_SYNTH) \
	  UNIT_NETLIST_SEEDS="$(UNIT_NETLIST_SEEDS)" UNIT_NETLIST_TIMEOUT=$(UNIT_NETLIST_TIMEOUT) \
	  UNIT_NETLIST_MODELS="$(NETLIST_VERILATOR_MODELS)" DV_TB_FILES="$(DV_TB_FILES)" VERILATOR=$(VERILATOR) \
	  DV_JOBS=$(DV_JOBS) DV_CXX_OPT=$(DV_CXX_OPT) DV_CXX_OPT_SLOW=$(DV_CXX_OPT_SLOW) \
	  scripts/unit_netlist_test.sh $(NETLIST_UNIT)

# Sequential equivalence of each NETLIST_UNIT's RTL and the netlist that unit-netlist-test synthesized, outside
# CI. Synthesis is not started here.
.PHONY: unit-netlist-equiv
UNIT_EQUIV_LIBS = $(filter-out %/fakeram_256x128.lib %/fakeregfile_32x46.lib %/fakeregfile_64x64.lib \
  %/fakeregfile_128x64.lib,$(shell $(FLOW) LUD_BUILD=x1 LUD_LANES=1 -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p'))

unit-netlist-equiv:
	@status=0; for unit in $(NETLIST_UNIT); do \
	  netlist=$(UNIT_NETLIST_SYNTH)/results/asap7/lud_$$unit/base/1_2_yosys.v; \
	  if [ ! -s $$netlist ]; then echo "FAIL unit-netlist-equiv $$unit (no netlist, run make unit-netlist-test)"; \
	    status=1; continue; fi; \
	  UNIT_EQUIV_LIBS="$(UNIT_EQUIV_LIBS)" YOSYS=$(YOSYS) \
	    dv/netlist/lud_netlist_equiv.sh $$unit $$netlist $(UNIT_NETLIST_BUILD)/$$unit/equiv || status=1; \
	done; exit $$status

.PHONY: ci ci-jobs dv-ci ci-summary lint lint-verilator lint-slang lint-format lint-regs elab test test-full model mutants clean

# Every CI job runs under ci_job, which keeps its log and a PASS or FAIL line in $(CI_STATUS). The jobs run in
# parallel, one per core, and the summary reads the status lines in a fixed order. A job that never ran,
# because it crashed or something it needs failed, has no status line and reads as FAIL.
CI_STATUS := $(BUILD)/ci
CI_TIMEOUT ?= 3600
VERILATOR_JOBS ?= 2
ci_job = scripts/ci_job.sh $(1) $(CI_STATUS) $(CI_TIMEOUT)

LINT_JOBS := $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) lint-format lint-regs
ELAB_JOBS := $(addprefix elab-,$(BUILDS))
FORMAL_TASKS := credits_x2 credits_x1 order_x2 order_x1 content_x2 content_x1 timer_x2 timer_x1 cover_x2 \
  cover_x1
FORMAL_JOBS := $(addprefix formal-,$(FORMAL_TASKS))

ci:
	@rm -rf $(CI_STATUS) $(COVERAGE_DAT)
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O ci-jobs || true
	@$(MAKE) --no-print-directory ci-summary

# Make does not come back to a run whose model was still building until it has started every later job,
# so the top-level runs go through a make of their own that shares the job slots. Jobs start in this order.
ci-jobs: dv-ci test-units mutant-runs $(LINT_JOBS) $(ELAB_JOBS) $(FORMAL_JOBS) coverage-report

dv-ci:
	+@$(MAKE) --no-print-directory dv-ci-runs

ci-summary:
	@scripts/ci_summary.sh $(CI_STATUS) $(LINT_JOBS) $(ELAB_JOBS) $(FORMAL_JOBS) $(UNIT_JOBS) $(DV_CI_STATUS) \
	  $(MUTANT_STATUS) coverage-report

lint: $(LINT_JOBS)
lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@$(call ci_job,$@) env -C rtl $(VERILATOR) --lint-only -Wall --timing -f lud_$*.f -f checkers.f \
	  --top-module lud_top

lint-slang-%:
	@$(call ci_job,$@) env -C rtl $(SLANG) -q -f lud_$*.f -f checkers.f --top lud_top

lint-format:
	@$(call ci_job,$@) scripts/format_check.sh $(VERIBLE_FORMAT) $(RTL_SOURCES) $(DV_SOURCES)

# every offset, field mask and shift of sw/lud_regs.h against the testbench's register table
CC ?= cc
lint-regs:
	@mkdir -p $(BUILD)/regs
	@$(call ci_job,$@) bash -c '$(CC) -std=c99 -Wall -Werror -Isw -o $(BUILD)/regs/lud_regs_dump dv/regs/lud_regs_dump.c && \
	  diff <(gawk -f dv/regs/table_fields.awk dv/tests/cases/registers.txt | sort) <($(BUILD)/regs/lud_regs_dump | sort)'

# macros and the clock-gate cell are black boxes from their Liberty views
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ELAB_LIBS := $(addprefix $(ASAP7_LIB)/,fakeram_256x128.lib fakeregfile_32x46.lib fakeregfile_64x64.lib \
  fakeregfile_128x64.lib asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)

# an unintended latch, combinational loop, undriven or multiply driven net fails elab
elab: $(ELAB_JOBS)

elab-%:
	@mkdir -p $(BUILD)/elab
	@$(call ci_job,$@) env -C rtl $(YOSYS) -q -l $(abspath $(BUILD))/elab/$*.log -p "read_liberty -lib $(ELAB_LIBS); \
	  read_slang -D SYNTHESIS --keep-hierarchy -f lud_$*.f --top lud_top; \
	  hierarchy -check -top lud_top; proc; check -assert; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert"

# SymbiYosys proofs of lfc and the Tx Header Buffers of ltx, one job per task of dv/formal/link.sby. sby
# exits 0 only on PASS, so a failed, unknown or crashed proof fails the job.
.PHONY: formal $(FORMAL_JOBS)
formal: $(FORMAL_JOBS)

$(FORMAL_JOBS): formal-%:
	@mkdir -p $(BUILD)/formal
	@sed 's#@ROOT@#$(CURDIR)#g' dv/formal/link.sby > $(BUILD)/formal/$*.sby
	@$(call ci_job,$@) sby -f -d $(BUILD)/formal/$* $(BUILD)/formal/$*.sby $*

# Unit testbenches, each self-checking in Verilator and in Icarus. In CI the Icarus runs are shorter than the
# Verilator runs (UNIT_LENGTH=ci) and run the same checks. UNIT_LENGTH=full gives Icarus the Verilator length.
UNIT_LENGTH ?= ci
UNIT_DIRS := common prot epsch pbuf dma hs
# The Icarus half of the hs testbench takes about ten minutes of processor time, so it runs in make test-full
# only.
UNIT_FULL_ONLY := test-hs-icarus
UNIT_JOBS := test-pbuf-icarus test-link-pair-icarus test-lane-icarus test-lane-verilator \
  $(filter-out test-pbuf-icarus test-link-pair-icarus test-lane-icarus test-lane-verilator $(UNIT_FULL_ONLY), \
  $(foreach unit,$(UNIT_DIRS) lane ltx link-pair lrx,test-$(unit)-verilator test-$(unit)-icarus))
UNIT_FULL_JOBS := $(UNIT_JOBS) $(UNIT_FULL_ONLY)
.PHONY: test-units test-units-full $(UNIT_FULL_JOBS) $(foreach unit,$(UNIT_DIRS) lane ltx lrx,test-$(unit))

test-units: $(UNIT_JOBS)
test-units-full: $(UNIT_FULL_JOBS)

test-common test-prot test-epsch test-pbuf test-dma test-hs test-lane test-lrx: test-%: test-%-verilator test-%-icarus
test-ltx: test-ltx-verilator test-ltx-icarus test-link-pair-verilator test-link-pair-icarus

$(foreach unit,$(UNIT_DIRS),test-$(unit)-verilator test-$(unit)-icarus):
	@mkdir -p $(COVERAGE_DAT)
	@$(call ci_job,$@) $(MAKE) --no-print-directory -C dv/$(word 2,$(subst -, ,$@)) $(lastword $(subst -, ,$@)) \
	  BUILD=$(abspath $(BUILD))/$(word 2,$(subst -, ,$@)) UNIT_LENGTH=$(UNIT_LENGTH) $(unit_coverage)

test-lane-verilator test-lane-icarus:
	@mkdir -p $(COVERAGE_DAT)
	@$(call ci_job,$@) $(MAKE) --no-print-directory -f dv/lane/lane.mk lane-$(subst test-lane-,test-,$@) \
	  BUILD=$(BUILD) UNIT_LENGTH=$(UNIT_LENGTH) $(unit_coverage)

test-ltx-verilator test-ltx-icarus test-link-pair-verilator test-link-pair-icarus test-lrx-verilator \
  test-lrx-icarus:
	@mkdir -p $(COVERAGE_DAT)
	@$(call ci_job,$@) $(MAKE) --no-print-directory run-$@ UNIT_LENGTH=$(UNIT_LENGTH) $(unit_coverage)

# the Verilator half of each unit's testbench, run against each deliberate test bug
.PHONY: mutant-test-lane mutant-test-ltssm mutant-test-lfc mutant-test-ltx mutant-test-lrx mutant-test-prot \
  mutant-test-epsch mutant-test-pbuf mutant-test-dma mutant-test-csr mutant-test-pmu mutant-test-hs
mutant-test-lane mutant-test-ltssm:
	$(MAKE) -f dv/lane/lane.mk lane-test-verilator BUILD=$(BUILD)
mutant-test-lfc: run-test-link-pair-verilator
mutant-test-ltx: run-test-ltx-verilator run-test-link-pair-verilator
mutant-test-lrx: run-test-lrx-verilator
mutant-test-prot mutant-test-epsch mutant-test-pbuf mutant-test-dma mutant-test-hs:
	$(MAKE) -C dv/$(@:mutant-test-%=%) verilator BUILD=$(CURDIR)/$(BUILD)/$(@:mutant-test-%=%)
mutant-test-csr mutant-test-pmu:
	$(MAKE) -C dv/common verilator BUILD=$(CURDIR)/$(BUILD)/common

include dv/ltx/ltx.mk
include dv/lrx/lrx.mk
include dv/Makefile.dv
include model/model.mk
include scripts/mutants.mk

# Lines and branches of the RTL, and the test plan's cover points, over the CI runs of the unit testbenches
# and of the top-level tests on both builds. The report starts once those runs have ended, and a run that
# failed to leave its data fails it.
COVERAGE_REPORT := $(BUILD)/coverage/report
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_UNHIT := dv/coverage/known_unhit.txt
COVERAGE_LINE_TARGET := 90
COVERAGE_BRANCH_TARGET := 90

.PHONY: coverage coverage-report
coverage-report: dv-ci test-units
	@$(call ci_job,$@) scripts/coverage.sh $(COVERAGE_DAT) $(COVERAGE_REPORT) $(COVERAGE_EXCLUSIONS) \
	  $(COVERAGE_LINE_TARGET) $(COVERAGE_BRANCH_TARGET) $(COVERAGE_UNHIT)

coverage:
	@rm -rf $(CI_STATUS) $(COVERAGE_DAT)
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O coverage-report || true
	@cat $(CI_STATUS)/coverage-report.log 2> /dev/null || true
	@scripts/ci_summary.sh $(CI_STATUS) $(UNIT_JOBS) $(DV_CI_STATUS) coverage-report

# the CI list of unit and top-level tests, then the summary of those runs
test:
	@rm -rf $(CI_STATUS) $(COVERAGE_DAT)
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O test-units dv-ci-runs || true
	@scripts/ci_summary.sh $(CI_STATUS) $(UNIT_JOBS) $(DV_CI_STATUS)

# every unit test at full length and every top-level test
test-full:
	@rm -rf $(CI_STATUS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O test-units-full dv-full-runs UNIT_LENGTH=full || true
	@scripts/ci_summary.sh $(CI_STATUS) $(UNIT_FULL_JOBS) $(DV_FULL_STATUS)

clean:
	rm -rf $(BUILD)
