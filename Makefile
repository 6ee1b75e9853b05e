# Watzmann-ME build and test targets. Tool commands live in tools/.
include tools/tools.mk

TOP := wme_top
FILES := rtl/wme.f
BUILD := build
TESTS := dv/tests.list
LANDING := dv/tests_landing.list
LANDING_PERF := top_perf_top_41 top_perf_top_c_42 top_perf_top_nopair_43 top_perf_small_44 \
	top_perf_occupancy_45
PERF_LOGS := top_perf_top_41 top_perf_top_c_42 top_perf_top_nopair_43 top_perf_small_44 \
	top_perf_occupancy_45 top_perf_agg_top_47 top_perf_agg_small_48 top_perf_agg_occupancy_49 \
	top_perf_agg_top_nopair_50 top_perf_top10_313 top_perf_top_c10_314 \
	top_perf_top_nopair10_315 top_perf_small10_316 top_perf_occupancy10_317 \
	top_perf_top_32_46 top_perf_small_32_446
REGRESS := $(BUILD)/regress
# Every job of CI and make regress (a test, a build, a proof) fails past this limit
JOB_TIMEOUT ?= 900
export TEST_TIMEOUT ?= $(JOB_TIMEOUT)
export BUILD_TIMEOUT ?= $(JOB_TIMEOUT)
export FORMAL_TIMEOUT ?= $(JOB_TIMEOUT)
export PROOF_TIMEOUT ?= $(JOB_TIMEOUT)
export EQY_TIMEOUT ?= $(JOB_TIMEOUT)
VERILATOR ?= verilator
SLANG ?= slang

.PHONY: all lint test elab coverage formal mutants regress landing-list synth pnr clean

all: lint test elab coverage formal mutants

# Verilator -Wall and slang on the shipped build, and on the chroma submodules that
# are not yet instantiated in it
CHROMA_FILES_wme_fme_chroma := rtl/common/files.f rtl/fme/chroma.f
CHROMA_FILES_wme_swm_chroma := rtl/common/files.f rtl/swm/chroma.f
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILES)
	$(SLANG) --top $(TOP) -f $(FILES) --error-limit=50
	$(foreach top,wme_fme_chroma wme_swm_chroma,$(VERILATOR) --lint-only -Wall --top-module $(top) \
	  $(CHROMA_FILES_$(top):%=-f %) && $(SLANG) --top $(top) $(CHROMA_FILES_$(top):%=-f %) \
	  --error-limit=50 &&) true

# Tests of the per-landing list in the simulator, and the four targets projected
# from its 8-bit measurements. project.py is given the first of its sets only.
test:
	+dv/run_tests.sh $(LANDING) $(BUILD)/test '$(FILTER)'
	python3 -c 'import sys; sys.path[0] = "dv/perf"; import project; \
	  project.SETS = project.SETS[:1]; sys.exit(project.main())' $(LANDING_PERF:%=$(BUILD)/test/%.log)

# One-line RTL faults of the mutant table, each against its test. The four proved
# rows take 940 CPU seconds and up to 5.8 GB, so they run in make regress.
mutants:
	+MUTANT_ROWS=tests dv/mutants/run_mutants.sh $(BUILD)/mutants

# Line and branch coverage of rtl/ in Verilator over the per-landing list
coverage:
	+dv/coverage/run_coverage.sh $(BUILD)/coverage '$(FILTER)' $(LANDING)

# Release regression beyond .ci/run: every test of the full list in the simulator
# with the projection of every measurement, coverage over the full list, the check
# that the per-landing list reaches every point the full list reaches, and the
# proved mutant rows
.PHONY: regress-test regress-coverage regress-mutants
regress: regress-test regress-coverage regress-mutants
regress-mutants:
	+MUTANT_ROWS=proofs dv/mutants/run_mutants.sh $(REGRESS)/mutants
regress-test:
	+dv/run_tests.sh $(TESTS) $(REGRESS)/test
	python3 dv/perf/project.py $(PERF_LOGS:%=$(REGRESS)/test/%.log)
regress-coverage:
	mkdir -p $(REGRESS)/coverage
	git rev-parse --short HEAD >$(REGRESS)/coverage/commit.txt
	git status --porcelain --untracked-files=no | grep -q . && echo modified >>$(REGRESS)/coverage/commit.txt || true
	+COVERAGE_ALL=1 dv/coverage/run_coverage.sh $(REGRESS)/coverage; status=$$?; \
	  python3 dv/coverage/select_tests.py $(REGRESS)/coverage --check $(LANDING) && exit $$status

# The per-landing list again, from the coverage run of the last make regress
landing-list:
	python3 dv/coverage/select_tests.py $(REGRESS)/coverage --output $(LANDING) \
	  --always $(LANDING_PERF) \
	  --header "From the coverage run of make regress on commit $$(paste -sd' ' $(REGRESS)/coverage/commit.txt): $$(grep -E '^(rtl|cover points:) ' $(REGRESS)/coverage/summary.txt | tr -s ' ' | paste -sd';' | sed 's/;/; /')"

# SymbiYosys jobs of dv/formal
formal:
	+dv/formal/run_formal.sh $(BUILD)/formal

# Structural check: no latch, loop, undriven or multiply driven net
elab:
	$(ELAB_RUN) $(TOP) $(FILES) $(BUILD)/elab
	$(ELAB_RUN) wme_fme_chroma $(FILES) $(BUILD)/elab_fme_chroma
	$(ELAB_RUN) wme_swm_chroma syn/wme_swm_chroma.f $(BUILD)/elab_swm_chroma

# Full-size synthesis and timing at the slow corner
ASAP7_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM
AREA_LIBS = $(foreach name,SIMPLE AO OA INVBUF,$(wildcard $(ASAP7_LIBS)/asap7sc7p5t_$(name)_RVT_SS_nldm_*.lib.gz)) \
  $(ASAP7_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(foreach macro,fakeregfile_128x64 fakeregfile_32x46 fakeram7_256x32,$(ASAP7_LIBS)/$(macro).lib)
synth:
	$(SYNTH_RUN) $(TOP) $(FILES) syn/wme_top.sdc $(BUILD)/synth
	python3 syn/area_report.py $(BUILD)/synth/$(TOP).v $(AREA_LIBS) \
	  --prefix u_swm.u_ime_copy u_swm.u_fme_copy | tee $(BUILD)/synth/area.txt

# Layout of each unit at full size (UNIT=wme_cur for one), then the table of all.
# wme_fme is laid out and proved as six pieces, largest first: sad with its two
# views of levels 1 to 3 as boxes, the views, filter, select, and fme's top (with
# geometry) with sad, filter and select as boxes. A piece named MODULE_top is MODULE
# with the submodules of BOXES_MODULE_top as boxes.
UNITS := wme_ctl wme_sched wme_rdma wme_wdma wme_swm wme_cur wme_mvp wme_ime wme_fme wme_bip wme_agg
PIECES_wme_fme := wme_fme_sad_top wme_fme_filter wme_fme_views_levels23 wme_fme_views_level1 \
  wme_fme_top wme_fme_select
BOXES_wme_fme_top := wme_fme_sad wme_fme_filter wme_fme_select
BOXES_wme_fme_sad_top := wme_fme_views_level1 wme_fme_views_levels23
pieces = $(foreach unit,$(1),$(or $(PIECES_$(unit)),$(unit)))
PNR_UNITS = $(call pieces,$(or $(UNIT),$(UNITS)))
pnr:
	status=0; \
	$(foreach unit,$(PNR_UNITS),WME_BOXES='$(BOXES_$(unit))' $(PNR_RUN) $(unit) $(BUILD)/$(unit) || status=1;) \
	python3 syn/layout/report.py $(addprefix $(BUILD)/,$(PNR_UNITS)) && exit $$status

# Cells, registers, macros and area of the units that make pnr synthesized on their
# own (UNIT=wme_swm for one), from their netlists in PNR_BUILD
.PHONY: unit-area
unit-area:
	for unit in $(PNR_UNITS); do \
	  python3 syn/area_report.py $(PNR_BUILD)/$$unit/synth/$$unit.v $(AREA_LIBS) \
	    --prefix u_ime_copy u_fme_copy > $(PNR_BUILD)/$$unit/synth/area.txt || exit 1; \
	  echo "$$unit:"; cat $(PNR_BUILD)/$$unit/synth/area.txt; \
	done

# Equivalence of each routed unit with its RTL (UNIT=wme_cur for one, RTL_COMMIT
# for the RTL of a commit instead of the working tree)
PNR_BUILD ?= build/pnr
RTL_COMMIT ?= -
# Units and pieces proved through their synthesized netlist: the routed netlist
# against it register by register, then it against the RTL. sad's piece gave no
# answer in an hour when its routed netlist was set against the RTL at once.
EQ_VIA_SYNTH ?= wme_fme wme_fme_sad_top
.PHONY: equiv gl
equiv:
	@[ -n "$(UNIT)" ] || { echo "equiv: name the units in UNIT"; exit 1; }
	status=0; \
	$(foreach unit,$(call pieces,$(UNIT)),EQ_VIA_SYNTH='$(EQ_VIA_SYNTH)' EQ_BOXES='$(BOXES_$(unit))' \
	  $(EQ_RUN) $(unit) $(PNR_BUILD)/$(unit)/final.v $(BUILD)/equiv/$(unit) $(RTL_COMMIT) \
	  $(PNR_BUILD)/$(unit)/synth/$(patsubst %_top,%,$(unit)).v || status=1;) \
	exit $$status

# Gate-level runs of the full-size netlist of make synth
NETLIST ?= $(BUILD)/synth/$(TOP).v
gl:
	GL_RUN=$(GL_RUN) SIM_RUN=$(SIM_RUN) dv/gl/run_gl.sh $(NETLIST) $(BUILD)/gl '$(FILTER)'

clean:
	rm -rf $(BUILD)
