# Formal proofs with SymbiYosys; run from the repository root. Each block
# lists its tasks, as FILE.TASK of the .sby files in formal/<block>/, in its
# own fragment formal/<block>/formal.mk: FORMAL_JOBS_<block> for make
# formal, and FORMAL_FULL_JOBS_<block> for the long proofs of make
# formal-full, with their time limit in FORMAL_FULL_TIMEOUT_<block>.
BUILD ?= build
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_TIMEOUT ?= 600

include $(wildcard $(foreach block,$(BLOCKS),formal/$(block)/formal.mk))

formal_tasks = $(addprefix formal-$(1)-,$(FORMAL_JOBS_$(1)) $(FORMAL_FULL_JOBS_$(1)))

.PHONY: formal formal-full $(addprefix formal-,$(BLOCKS)) \
  $(foreach block,$(BLOCKS),$(call formal_tasks,$(block)))

formal: $(addprefix formal-,$(CHECK_BLOCKS))

formal-full:
	@set -e; $(foreach block,$(CHECK_BLOCKS),$(if $(FORMAL_FULL_JOBS_$(block)), \
	  $(MAKE) -s $(addprefix formal-$(block)-,$(FORMAL_FULL_JOBS_$(block))) \
	    FORMAL_TIMEOUT=$(FORMAL_FULL_TIMEOUT_$(block));))

# Every task must end in PASS, except a failure listed with its reason in
# formal/<block>/known_issues.txt, which is reported as KNOWN. A bounded
# task reports the depth from its .sby file, and an undecided induction or
# an unreached cover fails like a counterexample does.
define formal_block
formal-$(1): $(addprefix formal-$(1)-,$(FORMAL_JOBS_$(1)))

$(call formal_tasks,$(1)): formal-$(1)-%:
	@mkdir -p $(FORMAL_BUILD)/$(1)
	@job=$$*; file=$$$${job%%.*}; task=$$$${job#*.}; \
	  dir=$(FORMAL_BUILD)/$(1)/$$$${file}_$$$${task}; \
	  mode=$$$$(sed -n "s/^$$$$task: mode //p" formal/$(1)/$$$$file.sby); \
	  depth=$$$$(sed -n "s/^$$$$task: depth //p" formal/$(1)/$$$$file.sby); \
	  case $$$$mode in \
	    bmc) scope="bounded to depth $$$$depth" ;; \
	    prove) if grep -q "^$$$$task: abc pdr" formal/$(1)/$$$$file.sby; then \
	        scope="unbounded, PDR"; else scope="unbounded, k-induction"; fi ;; \
	    *) scope="covers within depth $$$$depth" ;; \
	  esac; \
	  if (cd formal/$(1) && timeout $(FORMAL_TIMEOUT) sby -f -d $$$$dir $$$$file.sby $$$$task) > $$$$dir.log 2>&1; then \
	    echo "formal $(1) $$$$file $$$$task: PASS, $$$$scope"; \
	  else \
	    grep -E "failed assertion|unreached cover|DONE" $$$$dir.log | sed 's/^/  /'; \
	    reason=$$$$(sed -n "s/^$$$$job | //p" formal/$(1)/known_issues.txt 2>/dev/null); \
	    if [ -n "$$$$reason" ]; then \
	      echo "formal $(1) $$$$file $$$$task: KNOWN FAIL, $$$$scope, see $$$$dir.log [$$$$reason]"; \
	    else \
	      echo "formal $(1) $$$$file $$$$task: FAIL, $$$$scope, see $$$$dir.log"; \
	      exit 1; \
	    fi; \
	  fi
endef
$(foreach block,$(BLOCKS),$(eval $(call formal_block,$(block))))
