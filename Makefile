SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SEED ?= 1
FORMAL_TIMEOUT ?= 600

CONFIGS := full layout formal
UNITS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))
# every top-level test, in the order of make top
TOP_TESTS ?= preempt_reassembly preempt_timestamp frer_streams frer_admission reset_pulses \
	rx_reset_count gig_ports frer_wrap host_reset random_init_walk timestamp_sweep \
	tx_reset_midframe latency_host_load all_ports_mixed latency all_ports_hotspot \
	all_ports_uniform safety_scrub_race frer_members psfp_meters psfp_shared_meter psfp_ipv gate_step_1s \
	gate_step_back_1s bad_frames admission_limits reset_tx phase_sweep gate_idle_open \
	gate_queued reset_core corner_swap_past reset_rx link_down_shared psfp_unmatched frer_latent \
	gate_step_30us gate_step_back_30us pcap_cases frer_hazard flood_multicast port_fault \
	gate_swap_past corner_link_down_shared psfp_max_sdu psfp_isolation corner_ue_replicated \
	gate_swap_all csr_access first_access copy_exhaustion corner_frer_wrap_window smoke_10g \
	fdb_learn_forward vlan_filter fault_lines preempt_latency preempt_load preempt_verify \
	corner_gate_close_fragment release_abandon safety_scrub_pass safety_stats safety_fail_safe \
	safety_residence safety_watchdog safety_inject host_to_line host_directed host_from_line \
	host_backpressure host_ts_record ts_flush_tagged release_withdraw release_withdraw_load \
	gate_other_mac_permit gate_step_permit preempt_window_open gate_too_long_edge \
	gate_too_long_wrap gate_too_long_swap gate_too_long_hold gate_too_long_hold_past \
	gate_too_long_rtag gate_too_long_mass gate_too_long_fits_new

# Constructors and initial blocks run once, so they are compiled without optimization. Every
# generated file is its own compile unit: Verilator otherwise concatenates them into one file per
# build job, where the largest group sets the build time and a change in one module changes the
# file that also holds most of the unchanged ones.
VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --output-split 20000 --output-groups 0 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Rebuilds of mutated copies reuse the compiled objects of unchanged modules. Only paths inside
# the checkout are made relative, because a base of / also rewrites the Verilator include path
# by the depth of the build folder, and a copy at another depth then misses every object.
ifneq ($(shell command -v ccache),)
OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
# without these ccache compiles every file that includes Verilator's precompiled header anew
export CCACHE_SLOPPINESS := pch_defines,time_macros
endif
ifneq ($(OBJCACHE),)
VFLAGS += -MAKEFLAGS OBJCACHE=$(OBJCACHE)
endif
RUN := dv/scripts/run_test.sh

# With COVERAGE=1 every test writes line, branch and cover-point data, which make coverage merges.
# A build folder holds one kind of build, so switch the folder together with the setting.
COVERAGE ?= 0
COV_DIR := $(abspath $(BUILD))/coverage
ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user
cov_file = +verilator+coverage+file+$(COV_DIR)/$(1).dat
$(shell mkdir -p $(COV_DIR))
endif

.PHONY: all lint elab test unit top model mutants formal coverage clean pnr measure measure-throughput measure-upsets measure-timestamps \
	$(addprefix lint-,$(CONFIGS)) $(addprefix elab-,$(CONFIGS))

all: lint test elab

# lint
lint: $(addprefix lint-,$(CONFIGS))

$(addprefix lint-,$(CONFIGS)): lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/$*.f --top-module tsn_switch_top
	slang -q -Werror -f rtl/$*.f --top tsn_switch_top

# elaboration checks
elab: $(addprefix elab-,$(CONFIGS))

$(addprefix elab-,$(CONFIGS)): elab-%:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- rtl/$*.f

# unit tests
unit: $(addprefix unit-,$(UNITS))

unit-%:
	mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/unit-$*/obj -f dv/unit/$*/files.f \
		--top-module tb_$* >$(BUILD)/unit-$*.build.log 2>&1 || \
		(tail -30 $(BUILD)/unit-$*.build.log; echo "FAIL  unit-$* (build)"; exit 1)
	$(RUN) unit-$* $(BUILD)/unit-$*/run.log $(BUILD)/unit-$*/obj/Vtb_$* $(RUNFLAGS) \
		$(call cov_file,unit-$*)

# top-level tests
TOP_BIN := $(BUILD)/top/obj/Vtb_top
MODEL_C := $(filter-out %_test.c,$(wildcard dv/model/*.c))

$(TOP_BIN): $(wildcard rtl/*/*.sv dv/tb/*.sv dv/tb/*.svh dv/model/*.c dv/model/*.h) rtl/full.f dv/tb/tb_top.f
	mkdir -p $(BUILD)/top
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/top/obj -f rtl/full.f -f dv/tb/tb_top.f \
		--top-module tb_top -CFLAGS -I$(CURDIR)/dv/model $(addprefix $(CURDIR)/,$(MODEL_C)) \
		>$(BUILD)/top/build.log 2>&1 || \
		(tail -30 $(BUILD)/top/build.log; echo "FAIL  top (build)"; exit 1)

top: $(addprefix top-,$(TOP_TESTS))

# The throughput tests run a shorter window in the suite and the upset campaign fewer upsets.
# Both check the same rules there, and the measure-* targets below run them at full length.
TOP_ARGS_all_ports_uniform := +run_us=30 +warm_us=10
TOP_ARGS_all_ports_hotspot := +run_us=30 +warm_us=10
TOP_ARGS_gig_ports := +run_us=80 +warm_us=30
TOP_ARGS_all_ports_mixed := +run_us=30 +warm_us=30
TOP_ARGS_fault_campaign := +upsets=1000

# A test that reaches its limit of processor time fails. Each limit is at least twice the CPU time of its
# tests (480 s by default in run_test.sh), so that one hung test delays CI by minutes only.
top-fault_campaign top-safety_scrub_pass top-frer_admission top-preempt_reassembly \
top-preempt_timestamp: \
	export TEST_TIMEOUT := 900

top-gate_step_permit: export TEST_TIMEOUT := 1200

top-%: $(TOP_BIN)
	$(RUN) top-$* $(BUILD)/top/$*.log $(TOP_BIN) $(RUNFLAGS) +test=$* +seed=$(SEED) \
		+out=$(BUILD)/top/$* $(TOP_ARGS_$*) $(call cov_file,top-$*)

# full-length measurements, outside CI
UPSETS ?= 10000
MEASURE_RATE := all_ports_uniform all_ports_hotspot gig_ports all_ports_mixed

measure: measure-throughput measure-upsets measure-timestamps

measure-throughput: $(addprefix measure-,$(MEASURE_RATE))

$(addprefix measure-,$(MEASURE_RATE)): measure-%: $(TOP_BIN)
	TEST_TIMEOUT=1800 $(RUN) measure-$* $(BUILD)/measure/$*.log $(TOP_BIN) $(RUNFLAGS) +test=$* \
		+seed=$(SEED) +out=$(BUILD)/measure/$*

measure-upsets: $(TOP_BIN)
	TEST_TIMEOUT=5400 $(RUN) measure-upsets $(BUILD)/measure/fault_campaign.log $(TOP_BIN) \
		$(RUNFLAGS) +test=fault_campaign +upsets=$(UPSETS) +seed=$(SEED) \
		+out=$(BUILD)/measure/fault_campaign

# Make starts the jobs of make test in this order. The longest jobs on two cores come first, and
# the unit benches, whose builds take one to five minutes, start after the longest top-level tests,
# so that the last jobs to start are short ones.
test: top-fault_campaign unit-gate $(addprefix top-,$(wordlist 1,16,$(TOP_TESTS))) \
	$(addprefix unit-,$(filter-out gate,$(UNITS))) top

# planted faults against the unit tests that pass, run test by test with the longest build and run
# first
MUTANT_TESTS ?= unit-gate unit-egress unit-csr unit-bufmgr unit-ingress unit-common unit-mac \
	unit-fwd unit-frer unit-sched unit-psfp

mutants:
	MUTANT_WORK=$(abspath $(BUILD))/mutants dv/mutants/run.sh $(MUTANT_TESTS)

# merged coverage of the tests run with COVERAGE=1 in the same build folder
coverage:
	$(RUN) coverage $(BUILD)/coverage.log dv/scripts/coverage.sh $(COV_DIR) 90

# SymbiYosys proofs at the formal size; a task that ends in anything but PASS fails, unless it is
# listed in dv/known_issues.txt
FORMAL_TASKS := pool-prove4 pool-bmc16 recover-prove gate-port0 gate-port1 gate-port2

formal: $(addprefix formal-,$(FORMAL_TASKS))

formal-%:
	mkdir -p $(BUILD)/formal
	cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/$* \
		$(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) >$(abspath $(BUILD))/formal/$*.log 2>&1; \
		status=$$?; tail -1 $(abspath $(BUILD))/formal/$*.log; \
		if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(abspath $(BUILD))/formal/$*.log; then \
		echo "PASS  formal-$*"; \
		elif grep -qE '^formal-$*([[:space:]]|$$)' $(CURDIR)/dv/known_issues.txt; then \
		echo "KNOWN formal-$* fails (listed in dv/known_issues.txt, exit $$status)"; \
		else echo "FAIL  formal-$* (exit $$status)"; exit 1; fi

# gate-level synthesis and timing on ASAP7, outside CI
synth: ; syn/run.sh $(BUILD)/synth
synth-%: ; syn/run.sh $(BUILD)/synth $*

# layout of each unit at the layout configuration with the OpenROAD flow, outside CI
PNR_UNITS ?= safety csr host_ts host_rx host_tx gate psfp frer time fwd stream_id ingress_arb \
	egress_sched egress_editor bufmgr port_g port_xg
PNR_DIR := $(abspath $(BUILD))/pnr

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/pnr/config.mk TSN_UNIT=$* WORK_HOME=$(PNR_DIR)
	pnr/check_reports.py $(PNR_DIR) $*

# models of the buffer release path, the MAC merge link and FRER recovery, outside CI
model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)

# timestamps of 10,000 frames under 100 phase settings of every port clock, outside CI
measure-timestamps: $(TOP_BIN)
	TEST_TIMEOUT=7200 $(RUN) measure-timestamps $(BUILD)/measure/timestamp_sweep.log $(TOP_BIN) \
		$(RUNFLAGS) +test=timestamp_sweep +seed=$(SEED) +ts_frames=10000 +ts_phases=100 \
		+out=$(BUILD)/measure/timestamp_sweep
