# Murphi model checks of the protocol and the snoop pipeline

RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
BUILD ?= ../build/model
TIMEOUT ?= 300
RUMURFLAGS ?= --deadlock-detection stuck

MODELS := ring_order snoop_pipeline

# Each case turns one rule off and must be refuted. The review cases run
# from their own start state with their actions only, the other message-level
# cases from memory with no action limit. The same review cases with every
# rule on must pass. Case 4 needs four agents when the hand-on keeps two
# tokens, so with three it runs with a hand-on that keeps P alone. Case 7
# runs with four agents.
FOUR_AGENTS := AGENTS=4 STOPS=5 MEM=4 MASKS=16 TOKENS=5
CASES := two_stores p_return_buffered delayed_hand_on few_token_reader \
  writer_takes_tokens merge_token_message request_before_data \
  take_in_inject_cycle handon_store_pending copy_with_write_record \
  victim_turned_round \
  snoop_bypass hold_injection
FIXED := two_stores_fixed p_return_buffered_fixed delayed_hand_on_fixed \
  few_token_reader_fixed take_in_inject_cycle_fixed handon_store_pending_fixed \
  victim_turned_round_fixed

two_stores := ring_order SCENARIO=2 FIX_A1=false
p_return_buffered := ring_order SCENARIO=3 FIX_A2=false
delayed_hand_on := ring_order SCENARIO=4 HANDON_KEEP=1 FIX_A3=false
few_token_reader := ring_order SCENARIO=5 FIX_A4=false
writer_takes_tokens := ring_order OPS=0 STARTS=1 FIX_WRITER_TAKES_P=false
merge_token_message := ring_order OPS=0 STARTS=1 FIX_MERGE_DATA_ONLY=false
request_before_data := ring_order OPS=0 STARTS=1 FIX_REQ_BEHIND_DATA=false
take_in_inject_cycle := ring_order SCENARIO=6 FIX_INJECT_TAKE=false
handon_store_pending := ring_order $(FOUR_AGENTS) SCENARIO=7 FIX_HANDON_SPEND=false
copy_with_write_record := ring_order $(FOUR_AGENTS) SCENARIO=7 FIX_COPY_RECORDED=false
victim_turned_round := ring_order SCENARIO=8 FIX_TURN_PRIO=false
snoop_bypass := snoop_pipeline FIX_BYPASS=false
hold_injection := snoop_pipeline FIX_HOLD_INJECT=false
two_stores_fixed := ring_order SCENARIO=2
p_return_buffered_fixed := ring_order SCENARIO=3
delayed_hand_on_fixed := ring_order SCENARIO=4 HANDON_KEEP=1
few_token_reader_fixed := ring_order SCENARIO=5
take_in_inject_cycle_fixed := ring_order SCENARIO=6
handon_store_pending_fixed := ring_order $(FOUR_AGENTS) SCENARIO=7
victim_turned_round_fixed := ring_order SCENARIO=8

# sed expressions that set each NAME=VALUE constant of a case
setting = -e 's/^\(  $(word 1,$(subst =, ,$(1))) :\).*/\1 $(word 2,$(subst =, ,$(1)));/'
settings = $(foreach p,$(wordlist 2,99,$($(1))),$(call setting,$(p)))

.PHONY: all model cases clean
all: model
model: $(MODELS:%=$(BUILD)/%.pass)
cases: $(CASES:%=$(BUILD)/case_%.refuted) $(FIXED:%=$(BUILD)/case_%.pass)

$(BUILD):
	mkdir -p $@

# Generate, compile and run; a time-out or a missing summary is a failure
$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMURFLAGS) --quiet --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.log: $(BUILD)/%.bin
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $@.tmp 2>&1; status=$$?; \
	echo >> $@.tmp; echo "exit $$status" >> $@.tmp; \
	echo "seconds $$(( $$(date +%s) - start ))" >> $@.tmp; \
	mv $@.tmp $@

# A scenario reaches only some cover points, which rumur counts as errors;
# the full models must reach all of them
$(BUILD)/%.pass: $(BUILD)/%.log
	@states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $<); \
	secs=$$(sed -n 's/^seconds //p' $<); \
	errors=$$(sed -n 's/^[[:space:]]*\([0-9]*\) error(s) found.*/\1/p' $<); \
	missed=$$(grep -c 'not hit' $<); \
	echo "$*: $${states:-no} states explored in $$secs s"; \
	if grep -q '^exit 124' $<; then \
	  echo "$*: FAILED, no result within $(TIMEOUT) s"; exit 1; \
	fi; \
	if [ -z "$$states" ] || grep -q 'error trace for' $<; then \
	  sed -n '/error trace for/,+2p' $<; echo "$*: FAILED"; exit 1; \
	fi; \
	case $* in \
	case_*) \
	  if ! grep -q 'No error found' $< && [ "$$errors" != "$$missed" ]; then \
	    echo "$*: FAILED"; exit 1; \
	  fi;; \
	*) \
	  if ! grep -q 'No error found' $< || ! grep -q '^exit 0' $<; then \
	    grep 'not hit' $<; echo "$*: FAILED"; exit 1; \
	  fi;; \
	esac; \
	touch $@

$(BUILD)/%.refuted: $(BUILD)/%.log
	@if grep -q '^exit 124' $<; then \
	  echo "$*: FAILED, no counterexample within $(TIMEOUT) s"; exit 1; \
	fi; \
	if ! grep -q 'error trace for the error' $<; then \
	  echo "$*: FAILED, the rule is not needed"; exit 1; \
	fi; \
	echo "$*: refuted as expected ($$(sed -n '/error trace for/{n;n;p}' $< | \
	  sed 's/^[[:space:]]*//'))"; \
	touch $@

$(BUILD)/%.m: %.m | $(BUILD)
	cp $< $@

define case_rule
$(BUILD)/case_$(1).m: $(word 1,$($(1))).m | $(BUILD)
	sed $(call settings,$(1)) $$< > $$@
endef
$(foreach c,$(CASES) $(FIXED),$(eval $(call case_rule,$(c))))

.PRECIOUS: $(BUILD)/%.m $(BUILD)/%.c $(BUILD)/%.bin $(BUILD)/%.log

clean:
	rm -rf $(BUILD)
