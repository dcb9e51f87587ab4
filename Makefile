SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SEED ?= 1

CONFIGS := full layout formal
UNITS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))
# longest first, so that the last test to start under make -j is a short one
TOP_TESTS ?= gig_ports all_ports_uniform all_ports_hotspot bad_frames latency timestamp_sweep \
	reset_core tx_reset_midframe reset_pulses rx_reset_count first_access random_init_walk \
	reset_rx admission_limits reset_tx link_down_shared pcap_cases flood_multicast \
	phase_sweep fdb_learn_forward copy_exhaustion vlan_filter smoke_10g csr_access fault_lines \
	preempt_verify frer_latent frer_streams preempt_load preempt_latency preempt_timestamp \
	preempt_reassembly frer_members frer_wrap frer_hazard frer_admission \
	psfp_meters psfp_max_sdu psfp_isolation psfp_unmatched psfp_ipv \
	safety_scrub_pass safety_scrub_race safety_stats safety_fail_safe safety_residence \
	safety_watchdog safety_inject \
	gate_queued gate_idle_open gate_swap_past gate_swap_all gate_step_30us gate_step_back_30us \
	gate_step_1s gate_step_back_1s \
	host_to_line host_directed host_from_line host_backpressure host_reset host_ts_record

# constructors and initial blocks run once, so they are compiled without optimization
VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --output-split 20000 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Rebuilds of mutated copies reuse the compiled objects of unchanged modules. Only paths inside
# the checkout are made relative, because a base of / also rewrites the Verilator include path
# by the depth of the build folder, and a copy at another depth then misses every object.
ifneq ($(shell command -v ccache),)
OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif
ifneq ($(OBJCACHE),)
VFLAGS += -MAKEFLAGS OBJCACHE=$(OBJCACHE)
endif
RUN := dv/scripts/run_test.sh

.PHONY: all lint elab test unit top model mutants clean $(addprefix lint-,$(CONFIGS)) \
	$(addprefix elab-,$(CONFIGS))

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
# Verilator otherwise concatenates the C++ into one file per build job, and a mutated module
# would then change the file that holds most of the other modules.
UNIT_VFLAGS := --output-groups 0

unit: $(addprefix unit-,$(UNITS))

# the gate and MAC benches run for several minutes, past the default limit on a loaded machine
unit-gate unit-mac: export TEST_TIMEOUT := 3600

unit-%:
	mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(VFLAGS) $(UNIT_VFLAGS) -Mdir $(BUILD)/unit-$*/obj -f dv/unit/$*/files.f \
		--top-module tb_$* >$(BUILD)/unit-$*.build.log 2>&1 || \
		(tail -30 $(BUILD)/unit-$*.build.log; echo "FAIL  unit-$* (build)"; exit 1)
	$(RUN) unit-$* $(BUILD)/unit-$*/run.log $(BUILD)/unit-$*/obj/Vtb_$* $(RUNFLAGS)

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

# the upset campaign simulates about a millisecond under traffic on every port, past the
# suite's per-test limit, so it has its own target and limit
UPSETS ?= 10000

top-fault_campaign: $(TOP_BIN)
	TEST_TIMEOUT=5400 $(RUN) top-fault_campaign $(BUILD)/top/fault_campaign.log $(TOP_BIN) \
		$(RUNFLAGS) +test=fault_campaign +upsets=$(UPSETS) +seed=$(SEED) +out=$(BUILD)/top/fault_campaign

# the FRER member test and the passing gate tests run past the default limit when the suite
# loads every core
top-frer_members top-gate_idle_open top-gate_swap_all top-gate_swap_past: export TEST_TIMEOUT := 2400

top-%: $(TOP_BIN)
	$(RUN) top-$* $(BUILD)/top/$*.log $(TOP_BIN) $(RUNFLAGS) +test=$* +seed=$(SEED) +out=$(BUILD)/top/$*

test: top unit top-fault_campaign

# planted faults against the unit tests that pass
MUTANT_TESTS ?= unit-common unit-mac unit-ingress unit-fwd unit-bufmgr unit-egress unit-csr unit-psfp \
	unit-frer unit-sched unit-gate

mutants:
	MUTANT_WORK=$(abspath $(BUILD))/mutants dv/mutants/run.sh $(MUTANT_TESTS)

# gate-level synthesis and timing on ASAP7, outside CI
synth: ; syn/run.sh $(BUILD)/synth
synth-%: ; syn/run.sh $(BUILD)/synth $*

# models of the buffer release path, the MAC merge link and FRER recovery, outside CI
model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
