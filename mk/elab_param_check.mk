# Canned recipe for a block's elaboration check of one parameter
# (tests/<block>/params.mk): each refused value must stop Verilator's
# elaboration on the module named after the rule, each accepted value must
# elaborate. $(call elab_param_check,TARGET,TOP,FILE_LIST,PARAM,VALUE_PREFIX,
# RULE,REFUSED,ACCEPTED); logs in $(BUILD)/TARGET without its top- prefix.
define elab_param_check
@mkdir -p $(BUILD)/$(1:top-%=%)
@bad=0; \
for value in $(7); do \
  log=$(BUILD)/$(1:top-%=%)/$(4)_$$value.log; \
  if verilator --lint-only -Irtl --top-module $(2) -G$(4)="$(5)$$value" \
      $(filter-out +incdir+%,$(shell cat $(3))) > $$log 2>&1; then \
    echo "FAIL $(4)=$$value elaborated"; bad=1; \
  elif ! grep -q $(6) $$log; then \
    echo "FAIL $(4)=$$value stopped without naming the rule (log: $$log)"; bad=1; \
  fi; \
done; \
for value in $(8); do \
  log=$(BUILD)/$(1:top-%=%)/$(4)_$$value.log; \
  verilator --lint-only -Irtl --top-module $(2) -G$(4)="$(5)$$value" \
    $(filter-out +incdir+%,$(shell cat $(3))) > $$log 2>&1 || { echo "FAIL $(4)=$$value did not elaborate (log: $$log)"; bad=1; }; \
done; \
[ $$bad -eq 0 ] && echo "PASS $(1)"; exit $$bad
endef
