# MURPHI ORDERING MODELS

model_default_goal := $(.DEFAULT_GOAL)

BUILD ?= build
MODEL_SRC := model
MODEL_OUT := $(BUILD)/model
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT := 300

# name, source, rumur options, constants changed, expected result
# A constant given alone is set to false, NAME=VALUE sets it to VALUE. A plan
# variant runs on one thread so that the first counterexample found is always
# the same one.
MODEL_RUNS := \
  message:message:--threads~2~--deadlock-detection~stuck:none:pass \
  pipeline:pipeline:--threads~2~--deadlock-detection~off:OTHER_REQUESTS=1:pass \
  pipeline_plan_fill:pipeline:--threads~1~--deadlock-detection~off:BOOK_AFTER_SAME_WAY,BOOK_FILL_AFTER_SAME_WAY:victim~read~returns~stale~data \
  pipeline_plan_merge:pipeline:--threads~1~--deadlock-detection~off:CLOSE_MERGE_AT_INSTALL,OTHER_REQUESTS=1:install~lost~a~merged~write \
  pipeline_plan_wpt:pipeline:--threads~1~--deadlock-detection~off:HOLD_MATCHED_WPT,OTHER_REQUESTS=1:every~request~completes

model_field = $(subst ~, ,$(word $(2),$(subst :, ,$(1))))
MODEL_NAMES := $(foreach run,$(MODEL_RUNS),$(call model_field,$(run),1))

.PHONY: model
model: $(foreach name,$(MODEL_NAMES),$(MODEL_OUT)/$(name).ok)
	@echo "model: all $(words $(MODEL_NAMES)) runs gave the expected result"

$(MODEL_OUT):
	mkdir -p $@

# The runs are chained so that no more than two cores are used, even under -j.
define model_rule
$(MODEL_OUT)/$(1).m: $(MODEL_SRC)/$(2).m | $(MODEL_OUT)
	cp $$< $$@
	for change in $$(filter-out none,$$(subst $$(comma), ,$(4))); do \
	  constant=$$$${change%%=*}; value=false; \
	  case $$$$change in *=*) value=$$$${change#*=};; esac; \
	  grep -q "^  $$$$constant: " $$@ || { echo "model: no constant $$$$constant in $(2).m"; exit 1; }; \
	  sed -i "s/^  $$$$constant: [^;]*;/  $$$$constant: $$$$value;/" $$@; \
	done

$(MODEL_OUT)/$(1): $(MODEL_OUT)/$(1).m | $(5)
	@command -v $(RUMUR) > /dev/null || { echo "model: rumur not found (Debian package rumur)"; exit 1; }
	$(RUMUR) --quiet $(3) --output $$@.c $$<
	$(MODEL_CC) $(MODEL_CFLAGS) -o $$@ $$@.c -lpthread

$(MODEL_OUT)/$(1).ok: $(MODEL_OUT)/$(1) | $(5)
	@rm -f $$@
	@status=0; timeout $(MODEL_TIMEOUT) $$< > $$<.log 2>&1 || status=$$$$?; \
	summary="$$$$(grep -E 'states, .* rules fired' $$<.log | tail -n 1)"; \
	if [ "$(6)" = pass ]; then \
	  if [ $$$$status -eq 0 ] && grep -q 'No error found' $$<.log; then \
	    echo "model: $(1) passed,$$$$summary"; \
	  else \
	    echo "model: $(1) FAILED (exit $$$$status), see $$<.log"; exit 1; \
	  fi; \
	else \
	  if [ $$$$status -eq 1 ] && grep -q '$(6)' $$<.log; then \
	    echo "model: $(1) shows the expected violation: $(6)"; \
	  else \
	    echo "model: $(1) did not show '$(6)' (exit $$$$status), see $$<.log"; exit 1; \
	  fi; \
	fi
	@touch $$@
endef

comma := ,
model_previous :=
$(foreach run,$(MODEL_RUNS), \
  $(eval $(call model_rule,$(call model_field,$(run),1),$(call model_field,$(run),2),$(call model_field,$(run),3),$(call model_field,$(run),4),$(model_previous),$(call model_field,$(run),5))) \
  $(eval model_previous := $(MODEL_OUT)/$(call model_field,$(run),1).ok))

# Leave the including Makefile's default goal alone
.DEFAULT_GOAL := $(model_default_goal)
