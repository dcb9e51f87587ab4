BUILD ?= ../build/model
THREADS ?= 2
MODELS := bufmgr_pipe bufmgr_msg
# decisions of each model; with any one of them false the model must fail
DECISIONS_bufmgr_msg := LatchAtStart LinkWithCount ZeroAtFree FlushLeavesStarted WithdrawInOrder
DECISIONS_bufmgr_pipe := UseBypass ZeroAtFree ReleaseFirst HoldUntilRead

VARIANTS := $(foreach m,$(MODELS),$(foreach d,$(DECISIONS_$(m)),$(m)-no$(d)))

all: $(MODELS:%=$(BUILD)/%.ok)

# every decision is needed: its variant must give a counterexample
variants: $(VARIANTS:%=$(BUILD)/%.cex)

$(BUILD)/%.ok: %.m
	mkdir -p $(BUILD)
	rumur --threads $(THREADS) $< -o $(BUILD)/$*.c
	gcc -O2 -mcx16 -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	timeout 300 $(BUILD)/$* >$(BUILD)/$*.log 2>&1
	grep -q "No error found" $(BUILD)/$*.log
	touch $@

$(BUILD)/%.cex: $(MODELS:%=%.m)
	mkdir -p $(BUILD)
	sed "s/^  $(lastword $(subst -no, ,$*)): true;/  $(lastword $(subst -no, ,$*)): false;/" \
		$(firstword $(subst -no, ,$*)).m >$(BUILD)/$*.m
	! cmp -s $(BUILD)/$*.m $(firstword $(subst -no, ,$*)).m
	rumur --threads $(THREADS) $(BUILD)/$*.m -o $(BUILD)/$*.c
	gcc -O2 -mcx16 -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	timeout 300 $(BUILD)/$* >$(BUILD)/$*.log 2>&1; test $$? -ne 124
	grep -q "error(s) found" $(BUILD)/$*.log
	touch $@

.PHONY: all variants

# MAC merge link and FRER recovery pipeline
PROTOCOL_MODELS := mm_link frer_pipe

all: $(PROTOCOL_MODELS:%=$(BUILD)/%.ok)

.PHONY: $(PROTOCOL_MODELS)
$(PROTOCOL_MODELS): %: $(BUILD)/%.ok
