# =============================================================================
# Makefile : Toliman-BP build, lint, elaboration and test targets
# =============================================================================

PYTHON      ?= python3
BUILD       ?= build
TOP_F       := rtl/tol_top.f
WAIVERS     := rtl/lint/waivers.vlt
SMALL_PARAMS := -GN_MAX=8 -GM_MAX=8 -GW_MAX=3 -GG_MAX=4 -GK_MAX=4 -GNCP=1 -GMSG_WORDS=64
PYTEST      := $(PYTHON) -m pytest -q -p no:cacheprovider

# Parallel jobs: pytest workers and mutants, top-level simulations, compile
# jobs of one Verilator build, tb_top and tb_engine builds at once (about a
# gigabyte each), and the processes of make quality
JOBS                    ?= 4
export TOL_SIM_JOBS     ?= $(JOBS)
export TOL_BUILD_JOBS   ?= 2
export TOL_HEAVY_BUILDS ?= 1
QUALITY_JOBS            ?= 2

# TOL_COVERAGE=1 makes make test collect coverage and make coverage report it
TOL_COVERAGE ?=
export JOBS TOL_COVERAGE

.PHONY: all lint elab elab-full formal test coverage model mutants quality soak synth clean
.PHONY: pnr gate

all: lint elab test

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang (default warnings as errors), both builds
# -----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall --top-module tol_top $(WAIVERS) -f $(TOP_F)
	verilator --lint-only -Wall --top-module tol_top $(SMALL_PARAMS) $(WAIVERS) -f $(TOP_F)
	slang --top tol_top -f $(TOP_F) -Werror --error-limit 50
	slang --top tol_top -f $(TOP_F) -Werror --error-limit 50 $(subst -G,-G ,$(SMALL_PARAMS))

# -----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	bash syn/elab.sh $(BUILD)/elab

elab-full:
	mkdir -p $(BUILD)/elab
	ELAB_FULL=1 bash syn/elab.sh $(BUILD)/elab

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs at small sizes and their deliberate faults
# -----------------------------------------------------------------------------
formal:
	bash formal/run.sh $(BUILD)/formal

# -----------------------------------------------------------------------------
# Tests: unit and top-level, fixed seeds, with coverage builds if TOL_COVERAGE=1
# -----------------------------------------------------------------------------
test:
	$(PYTEST) -rP -n $(JOBS) --dist loadfile --durations=25 dv/tests

# -----------------------------------------------------------------------------
# Coverage: lines, branches and cover points of rtl/ over the whole suite
# -----------------------------------------------------------------------------
# With TOL_COVERAGE=1 the data of the last make test is reported, otherwise
# the suite is run here with coverage builds first.
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --jobs $(JOBS) $(if $(filter 1,$(TOL_COVERAGE)),--report-only)

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
model:
	bash dv/protocol/run_models.sh

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs, each on a copy of rtl/
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --jobs $(JOBS)

# -----------------------------------------------------------------------------
# Decoding quality with OSD enabled: engine RTL against the model, then the
# sweep and the rates beside it, outside CI (needs the Python package ldpc)
# -----------------------------------------------------------------------------
quality:
	$(PYTHON) dv/quality/quality.py --workers $(QUALITY_JOBS)

# -----------------------------------------------------------------------------
# Throughput soak: 2,000 rounds at one round per 768 cycles, outside CI
# -----------------------------------------------------------------------------
soak:
	TOL_LONG=1 $(PYTEST) -rP dv/tests/test_top.py::test_soak_throughput

# -----------------------------------------------------------------------------
# Synthesis: Yosys, OpenROAD repair and OpenSTA on ASAP7, unit by unit, outside CI
# -----------------------------------------------------------------------------
synth:
	mkdir -p $(BUILD)/synth
	bash syn/synth.sh $(BUILD)/synth

# -----------------------------------------------------------------------------
# Layout and gate level: OpenROAD flow on ASAP7 unit by unit, outside CI
# -----------------------------------------------------------------------------
# Each unit of PNR_UNITS runs the flow in build/pnr/<unit> from
# syn/pnr/config.mk, one unit after another. The check reads its reports
# whether or not the flow finished, writes them to build/pnr/<unit>/check.txt
# and adds a line to build/pnr/results.txt, and either failure fails pnr
# after the last unit. A unit that another one reads as a block (TOL_BLOCKS_
# of the config) has its abstract written after its flow passes, and the old
# abstract is removed first, so a failed block fails its parent too. A block
# must therefore come before its parent in PNR_UNITS (tol_cnp_row before
# tol_cnp, tol_gkp_llr_lane before tol_gkp_llr, the window store, load and
# FIFO before tol_window). The flow is run with -j1 because its synthesis
# rule has two targets, and under -j2 two syntheses of the same design start
# at once.
PNR_UNITS    ?= tol_crc32 tol_iterctl tol_gkp_llr_lane tol_ingest tol_decimate tol_csr
PNR_CONFIG   := syn/pnr/config.mk
PNR_WORK     := $(abspath $(BUILD)/pnr)
PNR_FLOW      = TMPDIR=/tmp $(MAKE) -j1 -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(PNR_WORK)/$(1) TOL_UNIT=$(1)
PNR_RESULTS   = $(PNR_WORK)/$(1)/results/asap7/$(1)/base
PNR_BLOCKS   := $(shell sed -n 's/^TOL_BLOCKS_[a-z0-9_]* *= *//p' $(PNR_CONFIG))
GATE_NETLIST ?= $(PNR_WORK)/tol_top/results/asap7/tol_top/base/1_2_yosys.v

pnr:
	mkdir -p $(PNR_WORK)
	: > $(PNR_WORK)/results.txt
	status=0; \
	for unit in $(PNR_UNITS); do \
	  mkdir -p $(PNR_WORK)/$$unit; \
	  rm -f $(call PNR_RESULTS,$$unit)/$$unit.lef $(call PNR_RESULTS,$$unit)/$${unit}_*.lib; \
	  flow=0; $(call PNR_FLOW,$$unit) || flow=$$?; \
	  case " $(PNR_BLOCKS) " in *" $$unit "*) \
	    [ $$flow -ne 0 ] || $(call PNR_FLOW,$$unit) do-generate_abstract || flow=$$?;; \
	  esac; \
	  check=PASS; \
	  $(PYTHON) syn/pnr/check.py $(PNR_WORK)/$$unit $(PNR_CONFIG) syn/tol_top.sdc $$unit \
	    > $(PNR_WORK)/$$unit/check.txt 2>&1 || check=FAIL; \
	  cat $(PNR_WORK)/$$unit/check.txt; \
	  echo "$$unit flow $$flow check $$check" >> $(PNR_WORK)/results.txt; \
	  [ $$flow -eq 0 ] && [ $$check = PASS ] || status=1; \
	done; \
	cat $(PNR_WORK)/results.txt; \
	exit $$status

gate:
	mkdir -p $(PNR_WORK)/tol_top
	$(call PNR_FLOW,tol_top) synth
	$(PYTHON) dv/tb/gate_run.py $(GATE_NETLIST) $(PNR_CONFIG) $(BUILD)/gate

clean:
	rm -rf $(BUILD)
