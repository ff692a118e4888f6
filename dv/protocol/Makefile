# Protocol models, checked with rumur. Each run is one model file with
# some constants overridden; a run past TIME_LIMIT seconds fails.

BUILD ?= ../../build/protocol
THREADS ?= 2
TIME_LIMIT ?= 300
RUMUR_FLAGS := --threads $(THREADS) --pack-state off --deadlock-detection stuck
CFLAGS := -std=c11 -O2 -mcx16

set = -e 's/^  $(1): [^;]*;/  $(1): $(2);/'

# runs that must pass
CHECKS := link_replay link_reset messages messages_channels messages_follow_ups \
  filter_pipeline filter_pipeline_sets agent_reset

SOURCE_link_replay := link_replay.m
SOURCE_link_reset := link_replay.m
EDIT_link_reset := $(call set,PHY_DEPTH,2) $(call set,PACKETS,1) $(call set,ERRORS,1) \
  $(call set,RESETS,3)
SOURCE_messages := messages.m
SOURCE_messages_channels := messages.m
EDIT_messages_channels := $(call set,GPU_LINES,2) $(call set,NUM_CPUS,1) $(call set,BUSY_LINES,0)
SOURCE_messages_follow_ups := messages.m
EDIT_messages_follow_ups := $(call set,CLIENT_FOLLOW_UPS,true) $(call set,CLIENT_PARKS,true) \
  $(call set,CLIENT_ERRORS,1) \
  $(call set,NUM_CLIENT_MSHRS,3) $(call set,NUM_GPU_MSHRS,3) $(call set,NUM_REGIONS,1) \
  $(call set,NUM_CPUS,1) $(call set,ALLOW_DRAIN,true)
SOURCE_filter_pipeline := filter_pipeline.m
SOURCE_filter_pipeline_sets := filter_pipeline.m
EDIT_filter_pipeline_sets := $(call set,NUM_SETS,2) $(call set,NUM_WAYS,1) $(call set,NUM_REGIONS,4) \
  $(call set,GPU_LOOKUPS,false) $(call set,MAINTENANCE_WALKS,1)
SOURCE_agent_reset := agent_reset.m

# runs with one decision reversed; each must find its counterexample
COUNTEREXAMPLES := four_channels recall_before_answers rdunique_drops_dirty \
  recall_skips_home_data gpu_does_not_hold bypass_back_to_back_only no_victim_queue \
  no_orphans no_poison early_flush_done link_fields_in_order_only no_request_timeout \
  no_link_quiet follow_up_keeps_view

SOURCE_four_channels := messages.m
EDIT_four_channels := $(EDIT_messages_channels) $(call set,FIVE_CHANNELS,false)
SOURCE_recall_before_answers := messages.m
EDIT_recall_before_answers := $(call set,RECALL_WAITS_FOR_ANSWERS,false)
SOURCE_rdunique_drops_dirty := messages.m
EDIT_rdunique_drops_dirty := $(call set,RDUNIQUE_RETURNS_DIRTY,false)
SOURCE_recall_skips_home_data := messages.m
EDIT_recall_skips_home_data := $(call set,RECALL_TAKES_HOME_DATA,false)
SOURCE_gpu_does_not_hold := messages.m
EDIT_gpu_does_not_hold := $(call set,GPU_HOLDS_LINE,false)
SOURCE_follow_up_keeps_view := messages.m
EDIT_follow_up_keeps_view := $(EDIT_messages_follow_ups) $(call set,ERROR_HANDS_OVER,false)
SOURCE_bypass_back_to_back_only := filter_pipeline.m
EDIT_bypass_back_to_back_only := $(call set,BYPASS_EVERY_DISTANCE,false)
SOURCE_no_victim_queue := filter_pipeline.m
EDIT_no_victim_queue := $(EDIT_filter_pipeline_sets) $(call set,VICTIM_QUEUE,false)
SOURCE_link_fields_in_order_only := link_replay.m
EDIT_link_fields_in_order_only := $(call set,LINK_FIELDS_FROM_DROPPED,false)
SOURCE_no_request_timeout := link_replay.m
EDIT_no_request_timeout := $(call set,REQUEST_TIMEOUT,false)
SOURCE_no_link_quiet := link_replay.m
EDIT_no_link_quiet := $(call set,PACKETS,1) $(call set,ERRORS,0) $(call set,RESETS,2) \
  $(call set,END_RESETS,1) $(call set,LINK_QUIET,false)
SOURCE_no_orphans := agent_reset.m
EDIT_no_orphans := $(call set,ORPHAN_RULE,false)
SOURCE_no_poison := agent_reset.m
EDIT_no_poison := $(call set,POISON_RULE,false)
SOURCE_early_flush_done := agent_reset.m
EDIT_early_flush_done := $(call set,FLUSH_DONE_WAITS,false)

.PHONY: all counterexamples clean
.SECONDARY:

all: $(addprefix $(BUILD)/,$(addsuffix .pass,$(CHECKS)))

counterexamples: $(addprefix $(BUILD)/,$(addsuffix .found,$(COUNTEREXAMPLES)))

.SECONDEXPANSION:
$(BUILD)/%.m: $$(SOURCE_$$*) Makefile
	@mkdir -p $(BUILD)
	sed -e '' $(EDIT_$*) $< > $@

$(BUILD)/%.c: $(BUILD)/%.m
	rumur $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# the verifier exits 1 on an error and timeout exits 124
$(BUILD)/%.pass: $(BUILD)/%.bin
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(grep -E '^[[:space:]]+[0-9]+ states, ' $(BUILD)/$*.log | tail -n 1); \
	echo "$*: exit $$status in $$seconds s:$$states"; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
	  echo "$*: FAILED, see $(BUILD)/$*.log"; exit 1; \
	fi; \
	touch $@

$(BUILD)/%.found: $(BUILD)/%.bin
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	error=$$(grep -m 1 -E "failed|violated|deadlock" $(BUILD)/$*.log); \
	echo "$*: exit $$status in $$seconds s:$$error"; \
	if [ $$status -ne 1 ] || [ -z "$$error" ]; then \
	  echo "$*: counterexample NOT found, see $(BUILD)/$*.log"; exit 1; \
	fi; \
	touch $@

clean:
	rm -rf $(BUILD)
