RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= 2
TIME_LIMIT ?= 300
MURPHI_BUILD ?= $(abspath $(CURDIR)/../../build/murphi)

# CONFIGURATIONS
# dz_msg_extra adds double-bit errors and an outside ReadClean master with
# two caches. dz_pipe_wake has three lines in a set of two ways, four core
# requests and no snoops or LR, which is what the free-MSHR wake-up needs.
MSG_EXTRA_EDIT := s/^  NUM_CACHES: 3;/  NUM_CACHES: 2;/; s/^  ENABLE_EXTRA: false;/  ENABLE_EXTRA: true;/
PIPE_WAKE_EDIT := s/^  NUM_LINES: 2; /  NUM_LINES: 3; /; s/^  NUM_WAYS: 1;/  NUM_WAYS: 2;/; \
  s/^  Line: scalarset(NUM_LINES);/  Line: 0..NUM_LINES-1;/; s/^  CORE_BUDGET: 3; /  CORE_BUDGET: 4; /; \
  s/^  SNOOP_BUDGET: 1;/  SNOOP_BUDGET: 0;/; s/^  ENABLE_LR: true;/  ENABLE_LR: false;/

CONFIGS := dz_msg dz_msg_extra dz_pipe dz_pipe_wake dz_l2

dz_msg_FLAGS := --deadlock-detection stuck
dz_msg_extra_FLAGS := --deadlock-detection stuck
dz_pipe_FLAGS := --deadlock-detection stuttering
dz_pipe_wake_FLAGS := --deadlock-detection stuttering
dz_l2_FLAGS := --deadlock-detection stuck

# VARIANTS
# config:switch:expected error. Each variant turns one fix off, and rumur
# must then report the error named here.
VARIANTS := \
  dz_msg_extra:FIX_MAKEUNIQUE_INSTALL:every.valid.copy.holds.the.latest.value \
  dz_msg_extra:FIX_AWVALID_COMMIT:WriteClean.committed.under.a.snoop \
  dz_msg_extra:FIX_WRITECLEAN_DIRTY:at.most.one.owner.of.dirty.data \
  dz_msg_extra:FIX_MAKEUNIQUE_SHARED:at.most.one.Unique.holder \
  dz_msg_extra:FIX_POISON_KEEP:poisoned.data.never.becomes.good \
  dz_pipe:FIX_INSTALL_FREES_MSHR:deadlock \
  dz_pipe:FIX_INSTALL_NO_INTERLOCK:MSHR.not.retired.within.the.bound \
  dz_pipe:FIX_LR_WINDOW:snoop.not.answered.within.the.bound \
  dz_pipe:FIX_LOAD_REGISTER:deadlock \
  dz_pipe_wake:FIX_WAKE_PASS:deadlock \
  dz_pipe_wake:FIX_LATE_FREE_WAKE:deadlock \
  dz_l2:FIX_VICTIM_DIR:every.L1.copy.is.tracked.by.the.L2 \
  dz_l2:FIX_VICTIM_SNOOP:at.most.one.Unique.holder \
  dz_l2:FIX_PUT_FIRST:Put.from.an.L1.the.directory.shows.absent \
  dz_l2:FIX_REPROBE:at.most.one.Unique.holder \
  dz_l2:FIX_RELEASE_FIRST:every.L1.copy.is.tracked.by.the.L2\|every.valid.copy.holds.the.latest.value \
  dz_l2:FIX_GRANT_AFTER_ANSWER:every.L1.copy.is.tracked.by.the.L2

field = $(word $(2),$(subst :, ,$(1)))
VARIANT_TARGETS := $(foreach v,$(VARIANTS),$(MURPHI_BUILD)/$(call field,$(v),1).$(call field,$(v),2).found)

.PHONY: all models variants clean
all: models variants

models: $(addprefix $(MURPHI_BUILD)/,$(addsuffix .pass,$(CONFIGS)))

variants: $(VARIANT_TARGETS)

$(MURPHI_BUILD):
	mkdir -p $@

$(MURPHI_BUILD)/dz_msg.m: dz_msg.m | $(MURPHI_BUILD)
	cp $< $@

$(MURPHI_BUILD)/dz_msg_extra.m: dz_msg.m | $(MURPHI_BUILD)
	sed '$(MSG_EXTRA_EDIT)' $< > $@
	@grep -q '^  ENABLE_EXTRA: true;' $@

$(MURPHI_BUILD)/dz_l2.m: dz_l2.m | $(MURPHI_BUILD)
	cp $< $@

$(MURPHI_BUILD)/dz_pipe.m: dz_pipe.m | $(MURPHI_BUILD)
	cp $< $@

$(MURPHI_BUILD)/dz_pipe_wake.m: dz_pipe.m | $(MURPHI_BUILD)
	sed '$(PIPE_WAKE_EDIT)' $< > $@
	@grep -q '^  CORE_BUDGET: 4;' $@

# SHIPPED CONFIGURATIONS
$(MURPHI_BUILD)/%.pass: $(MURPHI_BUILD)/%.m
	$(RUMUR) --threads $(THREADS) $($*_FLAGS) --output $(MURPHI_BUILD)/$*.c $<
	$(CC) $(CFLAGS) -o $(MURPHI_BUILD)/$* $(MURPHI_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	if timeout $(TIME_LIMIT) $(MURPHI_BUILD)/$* > $(MURPHI_BUILD)/$*.log 2>&1; then rc=0; else rc=$$?; fi; \
	end=$$(date +%s); \
	states=$$(grep -A2 'State Space Explored' $(MURPHI_BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*//'); \
	echo "$*: exit $$rc, $$states ($$((end - start)) s wall)"; \
	if [ $$rc -ne 0 ]; then grep -A2 'error trace for\|not hit' $(MURPHI_BUILD)/$*.log | head -20; exit 1; fi
	@touch $@

# VARIANTS WITH ONE FIX REMOVED
define variant_rule
$(MURPHI_BUILD)/$(1).$(2).found: $(MURPHI_BUILD)/$(1).m
	sed 's/^  $(2): true;/  $(2): false;/' $$< > $(MURPHI_BUILD)/$(1).$(2).m
	@grep -q '^  $(2): false;' $(MURPHI_BUILD)/$(1).$(2).m
	$(RUMUR) --threads $(THREADS) $($(1)_FLAGS) --output $(MURPHI_BUILD)/$(1).$(2).c $(MURPHI_BUILD)/$(1).$(2).m
	$(CC) $(CFLAGS) -o $(MURPHI_BUILD)/$(1).$(2) $(MURPHI_BUILD)/$(1).$(2).c -lpthread
	@if timeout $(TIME_LIMIT) $(MURPHI_BUILD)/$(1).$(2) > $(MURPHI_BUILD)/$(1).$(2).log 2>&1; then rc=0; else rc=$$$$?; fi; \
	if [ $$$$rc -ne 1 ] || ! grep -A2 'error trace for' $(MURPHI_BUILD)/$(1).$(2).log | grep -q '$(subst .,[ .],$(3))'; then \
	  echo "$(1) with $(2) off: expected '$(subst ., ,$(3))', exit $$$$rc"; exit 1; fi; \
	states=$$$$(grep -A2 'State Space Explored' $(MURPHI_BUILD)/$(1).$(2).log | tail -1 | sed 's/^[[:space:]]*//'); \
	echo "$(1) with $(2) off: '$(subst ., ,$(3))' after $$$$states"
	@touch $$@
endef

$(foreach v,$(VARIANTS),$(eval $(call variant_rule,$(call field,$(v),1),$(call field,$(v),2),$(call field,$(v),3))))

clean:
	rm -rf $(MURPHI_BUILD)
