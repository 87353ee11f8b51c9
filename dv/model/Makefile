BUILD   ?= /tmp/thn_model
RUMUR   ?= rumur
CC      ?= cc
CFLAGS  ?= -O2 -mcx16
TIMEOUT ?= 300

comma := ,

# RUNS
# name:model:option edits:expected result ("pass", or a pattern the error report must match)
RUNS := \
  handshake:handshake:-:pass \
  handshake_strict:handshake:STRICT_CONTROLLER=true:pass \
  handshake_no_ack_in_phyupd:handshake:ACK_CTRLUPD_IN_PHYUPD=false:liveness.property..controller.update.answered \
  handshake_held_on_request:handshake:HELD_MEANS_GRANTED=false$(comma)STRICT_CONTROLLER=true:deadlock \
  handshake_early_switch:handshake:SWITCH_WAITS_FOR_BUS=false:codes.swapped.while.training.holds.the.bus \
  handshake_lp_after_reset:handshake:LP_WAIT_LOW_AT_RESET=false:low-power.request.withdrawn \
  apply_pipe:apply_pipe:-:pass \
  apply_pipe_clear_wins:apply_pipe:NEW_STEP_WINS=false:no.step.lost.or.duplicated \
  apply_pipe_early_drop:apply_pipe:DROP_AFTER_CODE=false:codes.change.outside.a.granted.window \
  apply_pipe_lp_race:apply_pipe:LP_SAME_CYCLE=false:no.request.under.low.power

field = $(word $(2),$(subst :, ,$(1)))
edits = $(if $(filter -,$(1)),,$(foreach e,$(subst $(comma), ,$(1)),-e 's/^\(  $(word 1,$(subst =, ,$(e))) *: *\)[a-z]*;/\1$(word 2,$(subst =, ,$(e)));/'))

NAMES := $(foreach r,$(RUNS),$(call field,$(r),1))

.PHONY: all clean
all: $(foreach n,$(NAMES),$(BUILD)/$(n).ok)
	@printf '%-28s %-6s %12s %8s\n' run result states seconds
	@cat $^

$(BUILD):
	mkdir -p $@

# A variant named with an expected error passes only if the checker stops on that error,
# so every check is shown to be able to fail.
define run_template
$(BUILD)/$(call field,$(1),1).ok: $(call field,$(1),2).m Makefile | $(BUILD)
	@rm -f $$@
	sed -e '' $(call edits,$(call field,$(1),3)) $(call field,$(1),2).m > $(BUILD)/$(call field,$(1),1).m
	$(RUMUR) --quiet --colour off $(BUILD)/$(call field,$(1),1).m --output $(BUILD)/$(call field,$(1),1).c
	$(CC) $(CFLAGS) -o $(BUILD)/$(call field,$(1),1) $(BUILD)/$(call field,$(1),1).c -lpthread
	@cd $(BUILD) && start=$$$$(date +%s) && \
	  { timeout $(TIMEOUT) ./$(call field,$(1),1) > $(call field,$(1),1).log 2>&1; rc=$$$$?; } ; \
	  seconds=$$$$(( $$$$(date +%s) - start )) ; \
	  states=$$$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(call field,$(1),1).log | tail -1) ; \
	  if [ $$$$rc -eq 124 ]; then echo "$(call field,$(1),1): did not finish in $(TIMEOUT) s"; exit 1; fi ; \
	  if [ "$(call field,$(1),4)" = pass ]; then \
	    if [ $$$$rc -ne 0 ] || ! grep -q 'No error found' $(call field,$(1),1).log; then \
	      echo "$(call field,$(1),1): error found, see $(BUILD)/$(call field,$(1),1).log"; exit 1; fi ; \
	    result=pass ; \
	  else \
	    if [ $$$$rc -eq 0 ] || ! grep -q '$(call field,$(1),4)' $(call field,$(1),1).log; then \
	      echo "$(call field,$(1),1): expected error '$(call field,$(1),4)' not found"; exit 1; fi ; \
	    result=fails ; \
	  fi ; \
	  printf '%-28s %-6s %12s %8s\n' $(call field,$(1),1) $$$$result "$$$$states" $$$$seconds > $(call field,$(1),1).ok
endef

$(foreach r,$(RUNS),$(eval $(call run_template,$(r))))

clean:
	rm -rf $(BUILD)
