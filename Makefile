# raspberry-sf build and check targets

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
export TMPDIR := /tmp
export RESULTS := $(BUILD)/results.txt

# Compiler cache for the generated C++, kept in the build folder. Mutant copies share it, so
# only the files of the mutated module compile again.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Line and branch coverage, and the covergroups and cover properties of the testbenches.
COVERAGE ?= 0
COVFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
VFLAGS := --main --exe --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
          -O2 --output-split 20000 -LDFLAGS -lz -j $(JOBS) $(COVFLAGS)
# The C++ is compiled in a second step, so Verilator's own memory is free by then. The settle
# and initialization code runs once and is compiled without optimization.
VMAKE := $(MAKE) --no-print-directory -j $(JOBS) OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0 -C
# The testbench's tests are coroutines that gcc takes a long time to optimize (one function of
# over 100,000 lines), so the files that hold them compile without optimization. The top builds
# therefore compile every generated file on its own (--output-groups 0).
# They take the precompiled header of the slow files, which is built with the same flags.
define tests_O0
grep -l '^VlCoroutine .*Vtiming.*{$$' $(1)/*.cpp | sed 's#.*/\(.*\)\.cpp$$#\1.o: override private OPT_FAST = $$(OPT_SLOW)\n\1.o: override private VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)\n\1.o: $$(VK_PCH_H).slow.gch#' > $(1)/tests_O0.mk
endef
# Independent simulations run side by side, one per core.
export SIM_JOBS ?= $(JOBS)

UNITS := $(sort $(notdir $(wildcard dv/unit/*)))
TOPS  := rsf_fabric rsf_fabric_layout rsf_fabric_pkt rsf_fabric_pkt_layout

.PHONY: all ci lint test targets coverage elab formal model mutants synth pnr gate gate-top clean $(addprefix unit-,$(UNITS)) top top-layout \
        top-pkt top-pkt-layout

all: lint test elab

# The command CI runs.
# Elab is one Yosys process and mutants run one at a time on a two-core machine, so the two
# share the machine. The two input-buffer row-reuse covers take 11 and 23 minutes on one core,
# so CI leaves them to make formal and keeps every proof and bounded check.
CI_FORMAL_SKIP := input_buffer:reuse input_buffer:packet_reuse
ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) -j 2 elab mutants
	$(MAKE) formal FORMAL_SKIP="$(CI_FORMAL_SKIP)"

# ---------------------------------------------------------------- unit tests
# Each dv/unit/NAME folder holds tb_NAME.sv, files.f and optionally runs
# (one line of plusargs per run; a missing runs file means one plain run).
# Unit models are not concatenated into groups, so a mutant copy recompiles only the files of
# its own module and takes the rest from the compiler cache.
define unit_rule
$(BUILD)/unit/$(1)/Vtb_$(1): $$(shell grep -v "^[-+/]" dv/unit/$(1)/files.f 2>/dev/null) $$(wildcard dv/unit/$(1)/*) rtl/rsf_pkg.sv
	@mkdir -p $(BUILD)/unit/$(1)
	@($(VERILATOR) $(VFLAGS) --output-groups 0 -Mdir $(BUILD)/unit/$(1) --top-module tb_$(1) -f dv/unit/$(1)/files.f \
	  && $(VMAKE) $(BUILD)/unit/$(1) -f Vtb_$(1).mk) > $(BUILD)/unit/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/unit/$(1)/build.log; echo "FAIL $(1)/build" >> $(RESULTS); exit 1)

unit-$(1): $(BUILD)/unit/$(1)/Vtb_$(1)
	@scripts/run_sims $(BUILD)/unit/$(1)/Vtb_$(1) dv/unit/$(1)/runs $(BUILD)/unit/$(1)
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

# ---------------------------------------------------------------- top tests
# The output-buffer contracts of formal/ are bound into both top builds.
TOP_SOURCES := $(wildcard rtl/*.sv rtl/*/*.sv dv/top/*.sv dv/top/*.svh dv/top/*.vlt dv/model/*.c dv/model/*.h formal/*.sv formal/*.f) dv/top/files.f
$(BUILD)/top/Vtb_rsf_fabric: $(TOP_SOURCES)
	@mkdir -p $(BUILD)/top
	@($(VERILATOR) $(VFLAGS) --output-groups 0 -Mdir $(BUILD)/top --top-module tb_rsf_fabric -f dv/top/files.f \
	  && $(call tests_O0,$(BUILD)/top) && $(VMAKE) $(BUILD)/top -f Vtb_rsf_fabric.mk -f tests_O0.mk) > $(BUILD)/top/build.log 2>&1 || (tail -40 $(BUILD)/top/build.log; echo "FAIL top/build" >> $(RESULTS); exit 1)

# Runs marked LONG in dv/top/runs are left out of make test and run here. The stamp wrap run
# simulates about 272,000 cycles, so the time limit of a run is longer here.
top: $(BUILD)/top/Vtb_rsf_fabric
	@SIM_TIMEOUT=$${SIM_TIMEOUT:-4000} scripts/run_sims $< dv/top/runs $(BUILD)/top

# The same suite on the layout build with shortened lengths and without the runs marked FULL
# or LONG. It is a bring-up check: the fabric targets are defined on the full build.
$(BUILD)/top_layout/Vtb_rsf_fabric: $(TOP_SOURCES)
	@mkdir -p $(BUILD)/top_layout
	@($(VERILATOR) $(VFLAGS) --output-groups 0 +define+RSF_TB_LAYOUT -Mdir $(BUILD)/top_layout --top-module tb_rsf_fabric -f dv/top/files.f \
	  && $(call tests_O0,$(BUILD)/top_layout) && $(VMAKE) $(BUILD)/top_layout -f Vtb_rsf_fabric.mk -f tests_O0.mk) > $(BUILD)/top_layout/build.log 2>&1 || (tail -40 $(BUILD)/top_layout/build.log; echo "FAIL top_layout/build" >> $(RESULTS); exit 1)

top-layout: $(BUILD)/top_layout/Vtb_rsf_fabric
	@RUN_SCOPE=layout SIM_ARGS=+quick scripts/run_sims $< dv/top/runs $(BUILD)/top_layout

# ---------------------------------------------------------------- packet top tests
# The packet testbench is built like the cell top: full size for top-pkt, layout sizes with
# shortened runs for top-pkt-layout, which make test runs.
PKT_SOURCES := $(wildcard rtl/*.sv rtl/*/*.sv dv/pkt/* dv/model/rsf_tb_common.* dv/top/rsf_tb_common_pkg.sv dv/top/rsf_tb_harness.svh formal/*.sv formal/*.f) rtl/rsf_fabric_pkt.f
$(BUILD)/top_pkt/Vtb_rsf_fabric_pkt: $(PKT_SOURCES)
	@mkdir -p $(BUILD)/top_pkt
	@($(VERILATOR) $(VFLAGS) --output-groups 0 -Mdir $(BUILD)/top_pkt --top-module tb_rsf_fabric_pkt -f dv/pkt/files.f \
	  && $(call tests_O0,$(BUILD)/top_pkt) && $(VMAKE) $(BUILD)/top_pkt -f Vtb_rsf_fabric_pkt.mk -f tests_O0.mk) > $(BUILD)/top_pkt/build.log 2>&1 || (tail -40 $(BUILD)/top_pkt/build.log; echo "FAIL top_pkt/build" >> $(RESULTS); exit 1)

top-pkt: $(BUILD)/top_pkt/Vtb_rsf_fabric_pkt
	@SIM_TIMEOUT=$${SIM_TIMEOUT:-4000} scripts/run_sims $< dv/pkt/runs $(BUILD)/top_pkt

$(BUILD)/top_pkt_layout/Vtb_rsf_fabric_pkt: $(PKT_SOURCES)
	@mkdir -p $(BUILD)/top_pkt_layout
	@($(VERILATOR) $(VFLAGS) --output-groups 0 +define+RSF_TB_LAYOUT -Mdir $(BUILD)/top_pkt_layout --top-module tb_rsf_fabric_pkt -f dv/pkt/files.f \
	  && $(call tests_O0,$(BUILD)/top_pkt_layout) && $(VMAKE) $(BUILD)/top_pkt_layout -f Vtb_rsf_fabric_pkt.mk -f tests_O0.mk) > $(BUILD)/top_pkt_layout/build.log 2>&1 || (tail -40 $(BUILD)/top_pkt_layout/build.log; echo "FAIL top_pkt_layout/build" >> $(RESULTS); exit 1)

top-pkt-layout: $(BUILD)/top_pkt_layout/Vtb_rsf_fabric_pkt
	@RUN_SCOPE=layout SIM_ARGS=+quick scripts/run_sims $< dv/pkt/runs $(BUILD)/top_pkt_layout

# The fabric targets: these lines of dv/top/runs at full length on the full build.
TARGET_RUNS := zero_load zero_load_eager2 throughput_uniform throughput_uniform_eager2 \
               throughput_trans_diagonal throughput_trans_diagonal_eager2 throughput_bi_diagonal \
               throughput_bi_diagonal_eager2 delay_shadow delay_shadow_eager2 fault_failover cm_out
empty :=
space := $(empty) $(empty)

targets: $(BUILD)/top/Vtb_rsf_fabric
	@grep -E '^(KNOWN |FULL |LONG )*($(subst $(space),|,$(TARGET_RUNS))) ' dv/top/runs > $(BUILD)/top/targets.runs
	@[ $$(wc -l < $(BUILD)/top/targets.runs) -eq $(words $(TARGET_RUNS)) ] || { echo "FAIL top/targets (a target line is missing from dv/top/runs)" | tee -a $(RESULTS); exit 1; }
	@SIM_TIMEOUT=$${SIM_TIMEOUT:-4000} scripts/run_sims $< $(BUILD)/top/targets.runs $(BUILD)/top

# Everything is built first, one compiler per core, then every run of the unit benches goes
# through one pool of SIM_JOBS runs, and then both layout suites through another. The two top
# builds start first and the benches follow by the size of their sources, largest first, so
# the short builds and runs fill the cores at the end instead of one long job running alone.
# A build that failed in the pool is tried again on its own, which records it and prints its
# log. The top-level suites run on the layout build. FULL=1 adds the fabric targets and the
# packet suite on the full build, which CI leaves out because the full builds do not fit its
# time budget (see the README).
FULL ?=
UNITS_BY_SIZE := $(shell for u in $(UNITS); do echo "$$(cat $$(grep -v '^[-+]' dv/unit/$$u/files.f) 2>/dev/null | wc -c) $$u"; done | sort -rn | cut -d' ' -f2)
UNIT_BINS := $(foreach u,$(UNITS_BY_SIZE),$(BUILD)/unit/$(u)/Vtb_$(u))
LAYOUT_BINS := $(BUILD)/top_layout/Vtb_rsf_fabric $(BUILD)/top_pkt_layout/Vtb_rsf_fabric_pkt

test:
	@rm -f $(BUILD)/results.txt
	@mkdir -p $(BUILD)
	@for d in $(BUILD)/unit $(BUILD)/top $(BUILD)/top_layout $(BUILD)/top_pkt_layout; do [ -d $$d ] && find $$d -name '*.dat' -delete; done; true
	@$(MAKE) --no-print-directory -k -j $(JOBS) JOBS=1 $(LAYOUT_BINS) $(UNIT_BINS) > /dev/null 2>&1 || true
	@rm -f $(BUILD)/results.txt
	@fail=0; for b in $(UNIT_BINS) $(LAYOUT_BINS); do $(MAKE) -s --no-print-directory $$b || fail=1; done; \
	  suites=(); for u in $(UNITS_BY_SIZE); do \
	    [ -x $(BUILD)/unit/$$u/Vtb_$$u ] && suites+=($(BUILD)/unit/$$u/Vtb_$$u dv/unit/$$u/runs $(BUILD)/unit/$$u); done; \
	  [ $${#suites[@]} -gt 0 ] && { scripts/run_sims "$${suites[@]}" || fail=1; }; \
	  suites=(); \
	  [ -x $(BUILD)/top_layout/Vtb_rsf_fabric ] && suites+=($(BUILD)/top_layout/Vtb_rsf_fabric dv/top/runs $(BUILD)/top_layout); \
	  [ -x $(BUILD)/top_pkt_layout/Vtb_rsf_fabric_pkt ] && suites+=($(BUILD)/top_pkt_layout/Vtb_rsf_fabric_pkt dv/pkt/runs $(BUILD)/top_pkt_layout); \
	  [ $${#suites[@]} -gt 0 ] && { RUN_SCOPE=layout SIM_ARGS=+quick scripts/run_sims "$${suites[@]}" || fail=1; }; \
	  if [ -n "$(FULL)" ]; then $(MAKE) --no-print-directory targets || fail=1; \
	    $(MAKE) --no-print-directory top-pkt || fail=1; fi; \
	  scripts/summary $(BUILD)/results.txt; exit $$fail

# ---------------------------------------------------------------- coverage
# The test suite built again with coverage in its own folder, then line and branch coverage of
# rtl/ with the exclusions and their reasons in dv/coverage_exclusions.txt. Test failures there
# are printed, and the verdict is the coverage figure, every reachable covergroup bin hit and a
# data file beside every run log. Logs of an earlier pass are removed first, so a stale log is
# never taken for a run that lost its data.
# Some covergroup bins need the full build (y above 3, multicast fan-out above 16 ports), so the
# full cell top is also built with coverage and runs the lines of dv/top/runs marked FULL whose
# label starts with cover_. That build takes about 40 CPU-minutes to compile.
coverage:
	@[ -d $(BUILD)/coverage/build ] && find $(BUILD)/coverage/build -name '*.log' ! -name build.log -delete; true
	@$(MAKE) --no-print-directory test BUILD=$(BUILD)/coverage/build COVERAGE=1 || true
	@top=$(BUILD)/coverage/build/top; \
	  $(MAKE) --no-print-directory BUILD=$(BUILD)/coverage/build COVERAGE=1 $$top/Vtb_rsf_fabric \
	    || { echo "FAIL top/cover (the full build with coverage did not build)"; exit 1; }; \
	  grep -E '^((KNOWN|LONG) )*FULL ((KNOWN|LONG) )*cover_' dv/top/runs > $$top/cover.runs \
	    || { echo "FAIL top/cover (no line marked FULL with a cover_ label in dv/top/runs)"; exit 1; }; \
	  RESULTS=$(BUILD)/coverage/build/results.txt SIM_TIMEOUT=$${SIM_TIMEOUT:-4000} \
	    scripts/run_sims $$top/Vtb_rsf_fabric $$top/cover.runs $$top || true
	@scripts/coverage $(BUILD)/coverage $(addprefix $(BUILD)/coverage/build/,unit top top_layout top_pkt_layout)

# ---------------------------------------------------------------- lint
# Each build is linted on its own, side by side; every check runs even when another fails.
LINT_TOPS := $(addprefix lint-,$(TOPS))
.PHONY: $(LINT_TOPS)

lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(LINT_TOPS)

$(LINT_TOPS): lint-%:
	@mkdir -p $(BUILD)/lint
	@fail=0; \
	  $(VERILATOR) --lint-only -Wall -f rtl/$*.f --top-module $* lint/verilator.vlt \
	    > $(BUILD)/lint/$*.verilator.log 2>&1 || { cat $(BUILD)/lint/$*.verilator.log; fail=1; }; \
	  echo "lint $*: verilator $$([ $$fail = 0 ] && echo clean || echo FAILED)"; \
	  $(SLANG) -q --top $* -f rtl/$*.f > $(BUILD)/lint/$*.slang.log 2>&1 || { cat $(BUILD)/lint/$*.slang.log; fail=2; }; \
	  echo "lint $*: slang $$([ $$fail != 2 ] && echo clean || echo FAILED)"; \
	  exit $$fail

# ---------------------------------------------------------------- elab
# The full build does not fit Yosys on these machines (see the README), so the same RTL is
# read and flattened at the layout sizes.
elab:
	@mkdir -p $(BUILD)/elab
	@scripts/elab rsf_fabric_layout $(BUILD)/elab flat
	@scripts/elab rsf_fabric_pkt_layout $(BUILD)/elab flat

# ---------------------------------------------------------------- formal
# SymbiYosys proofs of the arbiters, control network and buffer accounting at four modules.
formal:
	@scripts/formal $(BUILD)/formal

# ---------------------------------------------------------------- protocol models
model:
	@scripts/model $(BUILD)/model

# ---------------------------------------------------------------- synthesis
# Needs FLOW_HOME (OpenROAD flow scripts). Per-module limits: SYNTH_TIMEOUT, SYNTH_CORES.
synth:
	@scripts/synth $(BUILD)/syn

# ---------------------------------------------------------------- layout
# Units of the layout build laid out one at a time (PNR_UNITS chooses them), then the
# gate-level check of every laid-out netlist.
PNR_UNITS ?=
pnr:
	@scripts/pnr $(BUILD)/pnr $(PNR_UNITS)
	@scripts/gate_check units $(BUILD)/pnr $(BUILD)/gate

gate:
	@scripts/gate_check units $(BUILD)/pnr $(BUILD)/gate

# The cell top at the layout size with the laid-out units as netlists and RTL for the rest,
# running the lines of dv/gate/runs. Each netlist is a hierarchical block, and the top is
# compiled by a sub-make of the hierarchical makefile, so the rules that keep the tests at -O0
# are included from the top's own makefile.
gate-top:
	@rm -rf $(BUILD)/gate_top && mkdir -p $(BUILD)/gate_top
	@scripts/gate_check top $(BUILD)/pnr $(BUILD)/gate_top || { echo "FAIL gate_top/sources" >> $(RESULTS); exit 1; }
	@($(VERILATOR) $(VFLAGS) --hierarchical --output-groups 0 +define+RSF_TB_LAYOUT -Mdir $(BUILD)/gate_top/obj --top-module tb_rsf_fabric -f $(BUILD)/gate_top/files.f \
	  && $(VMAKE) $(BUILD)/gate_top/obj -f Vtb_rsf_fabric_hier.mk hier_verilation && $(call tests_O0,$(BUILD)/gate_top/obj) \
	  && echo 'include tests_O0.mk' >> $(BUILD)/gate_top/obj/Vtb_rsf_fabric.mk \
	  && $(VMAKE) $(BUILD)/gate_top/obj -f Vtb_rsf_fabric_hier.mk hier_build) > $(BUILD)/gate_top/build.log 2>&1 || (tail -40 $(BUILD)/gate_top/build.log; echo "FAIL gate_top/build" >> $(RESULTS); exit 1)
	@RUN_SCOPE=layout SIM_TIMEOUT=$${SIM_TIMEOUT:-4000} scripts/run_sims $(BUILD)/gate_top/obj/Vtb_rsf_fabric dv/gate/runs $(BUILD)/gate_top

# ---------------------------------------------------------------- mutants
mutants:
	@scripts/mutants run $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
