SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SEED ?= 1
FORMAL_TIMEOUT ?= 600
FORMAL_KNOWN_TIMEOUT ?= 60

CONFIGS := full layout formal
UNITS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))
# every top-level test, longest simulated time first
TOP_TESTS ?= preempt_latency gate_step_permit safety_scrub_pass preempt_reassembly release_abandon frer_streams \
	preempt_timestamp reset_pulses phase_sweep psfp_meters psfp_shared_meter frer_admission \
	rx_reset_count bad_frames gig_ports timestamp_sweep frer_wrap preempt_verify random_init_walk \
	host_reset all_ports_mixed admission_limits latency frer_members latency_host_load preempt_load \
	gate_idle_open reset_core release_withdraw_load tx_reset_midframe safety_stats all_ports_hotspot \
	all_ports_uniform psfp_ipv reset_rx reset_tx corner_swap_past link_down_shared gate_step_30us \
	gate_step_back_30us gate_step_1s safety_scrub_race gate_step_back_1s release_withdraw \
	frer_hazard corner_gate_close_fragment gate_queued gate_swap_past pcap_cases flood_multicast \
	frer_latent psfp_unmatched port_fault psfp_max_sdu gate_swap_all safety_residence host_directed \
	first_access copy_exhaustion ts_flush_tagged csr_access host_backpressure fdb_learn_forward \
	safety_fail_safe psfp_isolation corner_link_down_shared corner_frer_wrap_window host_to_line \
	corner_ue_replicated safety_watchdog smoke_10g host_from_line vlan_filter fault_lines \
	host_ts_record safety_inject \
	gate_other_mac_permit preempt_window_open gate_too_long_edge \
	gate_too_long_wrap gate_too_long_swap gate_too_long_hold gate_too_long_hold_past \
	gate_too_long_rtag gate_too_long_mass gate_too_long_fits_new \
	release_abandon_gig preempt_counters preempt_rx_errors \
	gig_tag_insert link_loss_reports stats_sent_withdrawn meter_write_inject core_reset_tx_idle \
	preempt_wire_format xgmii_rx_lane4 xgmii_rx_first_control preempt_gate_close_gig \
	preempt_gate_close_10g gate_open_start_10g gate_open_start_gig preempt_abandon_tag \
	preempt_abandon_tag_gig preempt_stop_tag preempt_stop_tag_gig preempt_abandon_eof \
	preempt_abandon_eof_gig preempt_enable_gate preempt_enable_gate_gig preempt_respond_gate \
	preempt_respond_gate_gig

# Constructors and initial blocks run once, so they are compiled without optimization. Every
# generated file is its own compile unit: Verilator otherwise concatenates them into one file per
# build job, where the largest group sets the build time and a change in one module changes the
# file that also holds most of the unchanged ones.
VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --output-split 20000 --output-groups 0 \
	-MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
OPT_FAST := -O1

# The full top level and tb_mac never wait for a delay of zero, so they are built without the
# scheduling of #0 delays that Verilator keeps for any delay computed at run time. A #0 that runs
# anyway stops the simulation with a fatal error.
NO_ZERO_DELAY := --no-sched-zero-delay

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

.PHONY: all lint elab test unit top topf model mutants formal coverage clean pnr measure measure-throughput measure-upsets measure-timestamps \
	$(addprefix lint-,$(CONFIGS)) $(addprefix elab-,$(CONFIGS))

all: lint test elab

# lint
lint: $(addprefix lint-,$(CONFIGS))

$(addprefix lint-,$(CONFIGS)): lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/$*.f --top-module tsn_switch_top
	slang -q -Werror -f rtl/$*.f --top tsn_switch_top

# Elaboration checks. make elab runs the three builds one after another in one job, because the
# full and layout builds each take over 5 GB and two at once exhaust a small CI machine.
elab:
	status=0; for config in $(CONFIGS); do $(MAKE) --no-print-directory elab-$$config || status=1; \
		done; exit $$status

$(addprefix elab-,$(CONFIGS)): elab-%:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- rtl/$*.f

# unit tests
unit: $(addprefix unit-,$(UNITS))

# These benches are compiled without optimization, which saves more build time than their runs
# lose. Their mutant rebuilds use the same level, so they still find the clean objects in the cache.
QUICK_UNITS := csr common host merge ingress safety

$(addprefix unit-,$(QUICK_UNITS)): OPT_FAST := -O0

VFLAGS_mac := $(NO_ZERO_DELAY)

unit-%:
	mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(VFLAGS) -MAKEFLAGS OPT_FAST=$(OPT_FAST) $(VFLAGS_$*) -Mdir $(BUILD)/unit-$*/obj \
		-f dv/unit/$*/files.f --top-module tb_$* >$(BUILD)/unit-$*.build.log 2>&1 || \
		(tail -30 $(BUILD)/unit-$*.build.log; echo "FAIL  unit-$* (build)"; exit 1)
	$(RUN) unit-$* $(BUILD)/unit-$*/run.log $(BUILD)/unit-$*/obj/Vtb_$* $(RUNFLAGS) \
		$(call cov_file,unit-$*)

# unit-mac runs at two more seeds from the same build, because its traffic and timing are drawn
# at random
MAC_SEEDS := 2 3

unit: $(addprefix unit-mac-seed,$(MAC_SEEDS))

$(addprefix unit-mac-seed,$(MAC_SEEDS)): unit-mac-seed%: unit-mac
	$(RUN) unit-mac-seed$* $(BUILD)/unit-mac/run-seed$*.log $(BUILD)/unit-mac/obj/Vtb_mac \
		+verilator+rand+reset+2 +verilator+seed+$* $(call cov_file,unit-mac-seed$*)

# the verify and respond cases next to permitted frames, from the same build
unit: unit-mac-mpacket

unit-mac-mpacket: unit-mac
	$(RUN) unit-mac-mpacket $(BUILD)/unit-mac/run-mpacket.log $(BUILD)/unit-mac/obj/Vtb_mac \
		$(RUNFLAGS) +mpacket $(call cov_file,unit-mac-mpacket)

# the scheduler bench draws its gate windows and frames from the seed, so CI runs it at two more
SCHED_SEEDS := 2 3

unit: $(addprefix unit-sched-seed,$(SCHED_SEEDS))

$(addprefix unit-sched-seed,$(SCHED_SEEDS)): unit-sched-seed%: unit-sched
	$(RUN) unit-sched-seed$* $(BUILD)/unit-sched/run-seed$*.log $(BUILD)/unit-sched/obj/Vtb_sched \
		+verilator+rand+reset+2 +verilator+seed+$* $(call cov_file,unit-sched-seed$*)

# top-level tests
GATE_RULE := dv/formal/tsn_formal_gate_rule.sv dv/formal/tsn_formal_gate_bind.sv
TOP_BIN := $(BUILD)/top/obj/Vtb_top
MODEL_C := $(filter-out %_test.c,$(wildcard dv/model/*.c))
TB_C := $(wildcard dv/tb/*.c)

$(TOP_BIN): $(wildcard rtl/*/*.sv dv/tb/*.sv dv/tb/*.svh dv/model/*.c dv/model/*.h) $(GATE_RULE) rtl/full.f \
	dv/tb/tb_top.f $(TB_C)
	mkdir -p $(BUILD)/top
	$(VERILATOR) $(VFLAGS) -MAKEFLAGS OPT_FAST=$(OPT_FAST) $(NO_ZERO_DELAY) -Mdir $(BUILD)/top/obj \
		-f rtl/full.f -f dv/tb/tb_top.f \
		--top-module tb_top -CFLAGS -I$(CURDIR)/dv/model $(addprefix $(CURDIR)/,$(MODEL_C) $(TB_C)) \
		>$(BUILD)/top/build.log 2>&1 || \
		(tail -30 $(BUILD)/top/build.log; echo "FAIL  top (build)"; exit 1)

top: $(addprefix top-,$(TOP_TESTS))

# The same testbench on the formal build (two 10G ports, one 1G port, 16 cells), for cases that
# need its small buffer. Its generated C++ is about 60% of that of the full build.
# The cell conservation checker is bound into its buffer manager, which has the checker's size.
TOPF_TESTS ?= two_long_frames
TOPF_BIN := $(BUILD)/top-formal/obj/Vtb_top
CONSERVATION := dv/formal/tsn_formal_bufmgr_check.sv dv/formal/tsn_formal_bufmgr_bind.sv

$(TOPF_BIN): $(wildcard rtl/*/*.sv dv/tb/*.sv dv/tb/*.svh dv/model/*.c dv/model/*.h) $(GATE_RULE) rtl/formal.f \
	rtl/full.f dv/tb/tb_top.f $(TB_C) $(CONSERVATION)
	mkdir -p $(BUILD)/top-formal
	$(VERILATOR) $(VFLAGS) -MAKEFLAGS OPT_FAST=$(OPT_FAST) -Mdir $(BUILD)/top-formal/obj \
		-f rtl/formal.f -f dv/tb/tb_top.f $(CONSERVATION) \
		--top-module tb_top -CFLAGS -I$(CURDIR)/dv/model $(addprefix $(CURDIR)/,$(MODEL_C) $(TB_C)) \
		>$(BUILD)/top-formal/build.log 2>&1 || \
		(tail -30 $(BUILD)/top-formal/build.log; echo "FAIL  top-formal (build)"; exit 1)

topf: $(addprefix topf-,$(TOPF_TESTS))

topf-%: $(TOPF_BIN)
	$(RUN) topf-$* $(BUILD)/top-formal/$*.log $(TOPF_BIN) $(RUNFLAGS) +test=$* +seed=$(SEED) \
		+out=$(BUILD)/top-formal/$* $(call cov_file,topf-$*)

# Each seed starts every flop of the small build from other values, so two_long_frames runs at two
# more seeds. A run takes about 10 s.
TOPF_SEEDS := 2 3

topf: $(addprefix topf-two_long_frames-seed,$(TOPF_SEEDS))

$(addprefix topf-two_long_frames-seed,$(TOPF_SEEDS)): topf-two_long_frames-seed%: $(TOPF_BIN)
	$(RUN) topf-two_long_frames-seed$* $(BUILD)/top-formal/two_long_frames-seed$*.log $(TOPF_BIN) \
		+verilator+rand+reset+2 +verilator+seed+$* +test=two_long_frames +seed=$* \
		+out=$(BUILD)/top-formal/two_long_frames-seed$* \
		$(call cov_file,topf-two_long_frames-seed$*)

# The throughput tests run a shorter window in the suite and the upset campaign fewer upsets.
# Both check the same rules there, and the measure-* targets below run them at full length.
TOP_ARGS_all_ports_uniform := +run_us=30 +warm_us=10
TOP_ARGS_all_ports_hotspot := +run_us=30 +warm_us=10
TOP_ARGS_gig_ports := +run_us=80 +warm_us=30
TOP_ARGS_all_ports_mixed := +run_us=30 +warm_us=30
TOP_ARGS_fault_campaign := +upsets=1000

# A test that reaches its limit of processor time fails. Each limit is at least 1.6 times the CPU
# time of its tests with every core of the machine busy (480 s by default in run_test.sh), so that
# one hung test delays CI by minutes only.
top-preempt_reassembly top-preempt_timestamp top-preempt_latency top-gate_step_permit \
top-frer_streams top-release_abandon top-preempt_rx_errors top-preempt_counters \
top-release_abandon_gig top-preempt_gate_close_10g unit-gate: \
	export TEST_TIMEOUT := 900

# the two longest tests took 880 s to 900 s of processor time with every core busy, and
# top-preempt_gate_close_gig about 690 s on a loaded machine
top-fault_campaign top-safety_scrub_pass top-preempt_gate_close_gig: export TEST_TIMEOUT := 1500

top-%: $(TOP_BIN)
	$(if $(PLAN),echo "$* $${TEST_TIMEOUT:-480} $(TOP_ARGS_$*) $(call cov_file,top-$*)" >>$(PLAN), \
		$(RUN) top-$* $(BUILD)/top/$*.log $(TOP_BIN) $(RUNFLAGS) +test=$* +seed=$(SEED) \
		+out=$(BUILD)/top/$* $(TOP_ARGS_$*) $(call cov_file,top-$*))

# make test runs the top-level tests in TOP_GROUPS groups, dealt out in the order of TOP_TESTS so
# that the groups take about equal time. A group brings the switch up once and then runs each test
# in a copy of the simulator forked at the end of the bring-up, from where it goes on exactly as a
# run of its own. The group takes each test's line of the plan from make top-<name> PLAN=<file>,
# so every test keeps the limit and arguments of its own target, and a test with arguments of its
# own runs alone.
TOP_GROUPS ?= 18
top_groups := $(shell seq 1 $(TOP_GROUPS))
group_tests = $(foreach i,$(shell seq $(1) $(TOP_GROUPS) $(words $(TOP_TESTS))),$(word $(i),$(TOP_TESTS)))

.PHONY: top-groups $(addprefix topg-,$(top_groups))

top-groups: $(addprefix topg-,$(top_groups))

$(addprefix topg-,$(top_groups)): topg-%: $(TOP_BIN)
	mkdir -p $(BUILD)/top
	rm -f $(BUILD)/top/group$*.plan
	$(foreach t,$(call group_tests,$*),$(MAKE) -s --no-print-directory top-$(t) \
		PLAN=$(BUILD)/top/group$*.plan &&) true
	dv/scripts/run_group.sh $(BUILD)/top/group$*.plan $(BUILD)/top $(TOP_BIN) $(RUNFLAGS) \
		+seed=$(SEED)

# full-length measurements, outside CI, with a limit of processor time per part
UPSETS ?= 10000
UPSET_PARTS ?= 2
TS_FRAMES ?= 10000
TS_PHASES ?= 100
TS_PARTS ?= 4
MEASURE_LIMIT ?= 5400
MEASURE_RATE := all_ports_uniform all_ports_hotspot gig_ports all_ports_mixed

measure: measure-throughput measure-upsets measure-timestamps

measure-throughput: $(addprefix measure-,$(MEASURE_RATE))

$(addprefix measure-,$(MEASURE_RATE)): measure-%: $(TOP_BIN)
	TEST_TIMEOUT=1800 $(RUN) measure-$* $(BUILD)/measure/$*.log $(TOP_BIN) $(RUNFLAGS) +test=$* \
		+seed=$(SEED) +out=$(BUILD)/measure/$*

# The upset campaign and the timestamp sweep at full length are split into parts, one seed each
# from SEED on, which make -j3 runs three at a time. A short script sums the parts and applies the
# rules of the CI versions to the sum, and every part must pass on its own as well.
upset_parts := $(shell seq 1 $(UPSET_PARTS))
ts_parts := $(shell seq 1 $(TS_PARTS))
# share of part $(1) of $(2) parts in a total of $(3)
part_share = $$(( $(3) * $(1) / $(2) - $(3) * ($(1) - 1) / $(2) ))

.PHONY: $(addprefix measure-upsets-,$(upset_parts)) $(addprefix measure-timestamps-,$(ts_parts))

measure-upsets: $(addprefix measure-upsets-,$(upset_parts))
	$(RUN) measure-upsets $(BUILD)/measure/upsets.log dv/scripts/sum_parts.py upsets \
		$(foreach p,$(upset_parts),$(BUILD)/measure/upsets-$(p).log); \
		status=$$?; cat $(BUILD)/measure/upsets.log; exit $$status

$(addprefix measure-upsets-,$(upset_parts)): measure-upsets-%: $(TOP_BIN)
	-TEST_TIMEOUT=$(MEASURE_LIMIT) $(RUN) measure-upsets-$* $(BUILD)/measure/upsets-$*.log \
		$(TOP_BIN) +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + $* - 1 )) \
		+test=fault_campaign +upsets=$(call part_share,$*,$(UPSET_PARTS),$(UPSETS)) \
		+seed=$$(( $(SEED) + $* - 1 )) +out=$(BUILD)/measure/upsets-$*

# Make starts the jobs of make test in this order. The longest jobs on two cores come first, then
# the groups of top-level tests, and the unit benches, whose builds take one to five minutes, and
# the tests on the formal build start last, so that the last jobs to start are short ones.
test: top-fault_campaign unit-gate top-groups \
	$(addprefix unit-,$(filter-out gate,$(UNITS))) $(addprefix unit-mac-seed,$(MAC_SEEDS)) \
	unit-mac-mpacket $(addprefix unit-sched-seed,$(SCHED_SEEDS)) topf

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
# listed in dv/known_issues.txt and its DONE line holds the listed text. A listed task is stopped
# after FORMAL_KNOWN_TIMEOUT seconds.
# The closed-gate proof of a line port is its rule task and nine lemma tasks. Each task assumes
# only lemmas that the tasks before it in GATE_LEMMAS prove, so the rule task runs after them.
GATE_LEMMAS := hold state part above0 above1 falls read sum fits
GATE_PORTS := 0 1 2
# The attempt at an unbounded proof of cell conservation (bufmgr-cells_prove) does not end and
# runs outside CI.
FORMAL_TASKS := pool-prove4 pool-bmc16 recover-prove bufmgr-cells_bmc bufmgr-cells_scrub bufmgr-bmc \
	$(foreach p,$(GATE_PORTS),$(addprefix gate-port$(p)_,$(GATE_LEMMAS)) gate-port$(p))

formal: $(addprefix formal-,$(FORMAL_TASKS))

$(foreach p,$(GATE_PORTS),$(eval formal-gate-port$(p): $(addprefix formal-gate-port$(p)_,$(GATE_LEMMAS))))

formal_limit = $(if $(shell grep -E '^formal-$(1)[[:space:]]*\|' dv/known_issues.txt),$(FORMAL_KNOWN_TIMEOUT),$(FORMAL_TIMEOUT))

formal-%:
	mkdir -p $(BUILD)/formal
	cd dv/formal && timeout $(call formal_limit,$*) sby -f -d $(abspath $(BUILD))/formal/$* \
		$(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) >$(abspath $(BUILD))/formal/$*.log 2>&1; \
		status=$$?; tail -1 $(abspath $(BUILD))/formal/$*.log; \
		if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(abspath $(BUILD))/formal/$*.log; then \
		echo "PASS  formal-$*"; \
		elif $(CURDIR)/dv/scripts/known_issue.sh formal-$* $(abspath $(BUILD))/formal/$*.log 'DONE \('; then \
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
measure-timestamps: $(addprefix measure-timestamps-,$(ts_parts))
	$(RUN) measure-timestamps $(BUILD)/measure/timestamps.log dv/scripts/sum_parts.py timestamps \
		$(foreach p,$(ts_parts),$(BUILD)/measure/timestamps-$(p).log); \
		status=$$?; cat $(BUILD)/measure/timestamps.log; exit $$status

$(addprefix measure-timestamps-,$(ts_parts)): measure-timestamps-%: $(TOP_BIN)
	-TEST_TIMEOUT=$(MEASURE_LIMIT) $(RUN) measure-timestamps-$* $(BUILD)/measure/timestamps-$*.log \
		$(TOP_BIN) +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + $* - 1 )) \
		+test=timestamp_sweep +seed=$$(( $(SEED) + $* - 1 )) \
		+ts_frames=$(call part_share,$*,$(TS_PARTS),$(TS_FRAMES)) \
		+ts_phases=$(call part_share,$*,$(TS_PARTS),$(TS_PHASES)) +out=$(BUILD)/measure/timestamps-$*
