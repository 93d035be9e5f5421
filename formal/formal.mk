# Formal proofs with SymbiYosys; run from the repository root
BUILD ?= build
FORMAL_BUILD := $(abspath $(BUILD))/formal
# The inverse FFT tasks take minutes, so they come first and start at once
# under make -j.
FORMAL_JOBS := \
  latency_fft_inv.gapless latency_fft_inv.cover latency_fft_inv.prove \
  regs.prove regs.cover \
  out.credit out.watch out.drain out.cover \
  seg_buf.prove seg_buf.cover \
  int_fft.prove int_fft.cover \
  latency_out.bmc latency_out.cover \
  latency_out.prove latency_out.prove4 latency_out.bmc4 latency_out.cover4 \
  latency_seg_buf.bmc latency_seg_buf.cover \
  latency_theta.bmc latency_theta.cover \
  latency_fd_mimo.issue latency_fd_mimo.done latency_fd_mimo.cover \
  latency_fd_mimo.slot latency_fd_mimo.slot_cover \
  latency_pilot.prove latency_pilot.cover \
  latency_wiener.prove latency_wiener.cover \
  latency_waits.feed_slack latency_waits.stage2 latency_waits.cover \
  latency_waits.feed \
  latency_waits.prove latency_waits.prove_small

# The full-size pairing proof takes 15 to 20 minutes on one core, so it runs
# by hand with make formal-full and not in CI.
FORMAL_FULL_JOBS := latency_fd_mimo.slot_full
FORMAL_TIMEOUT ?= 600

.PHONY: formal formal-full $(addprefix formal-,$(FORMAL_JOBS) $(FORMAL_FULL_JOBS))

formal: $(addprefix formal-,$(FORMAL_JOBS))

formal-full:
	@$(MAKE) -s formal-latency_fd_mimo.slot_full FORMAL_TIMEOUT=2400

# Every task must end in PASS, except a failure listed with its reason in
# formal/known_issues.txt, which is reported as KNOWN. A bounded task reports the depth from its
# .sby file, and an undecided induction or an unreached cover fails like a
# counterexample does.
$(addprefix formal-,$(FORMAL_JOBS) $(FORMAL_FULL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@job=$*; file=$${job%%.*}; task=$${job#*.}; \
	  dir=$(FORMAL_BUILD)/$${file}_$${task}; \
	  mode=$$(sed -n "s/^$$task: mode //p" formal/$$file.sby); \
	  depth=$$(sed -n "s/^$$task: depth //p" formal/$$file.sby); \
	  case $$mode in \
	    bmc) scope="bounded to depth $$depth" ;; \
	    prove) scope="unbounded, k-induction" ;; \
	    *) scope="covers within depth $$depth" ;; \
	  esac; \
	  if (cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $$dir $$file.sby $$task) > $$dir.log 2>&1; then \
	    echo "formal $$file $$task: PASS, $$scope"; \
	  else \
	    grep -E "failed assertion|unreached cover|DONE" $$dir.log | sed 's/^/  /'; \
	    reason=$$(sed -n "s/^$$job | //p" formal/known_issues.txt); \
	    if [ -n "$$reason" ]; then \
	      echo "formal $$file $$task: KNOWN FAIL, $$scope, see $$dir.log [$$reason]"; \
	    else \
	      echo "formal $$file $$task: FAIL, $$scope, see $$dir.log"; \
	      exit 1; \
	    fi; \
	  fi
