# Tool bindings for the make targets; everything that names the team's tools lives here

SIM := tools/sim
SYNTH_TOOL := gatesyn
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
BUILD ?= build

.PHONY: elab synth

# ELABORATION CHECK
# Both builds are read whole; latches, combinational loops, undriven and
# multiply driven nets are refused.
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for lanes in 4 1; do \
	  echo "elab LANES=$$lanes"; \
	  $(SYNTH_TOOL) lint --top bcpr_top -G LANES=$$lanes --rules chip --no-latches \
	    -f rtl/bcpr.f > $(BUILD)/elab/lanes$$lanes.log 2>&1 \
	    || { cat $(BUILD)/elab/lanes$$lanes.log; echo "elab LANES=$$lanes FAILED"; exit 1; }; \
	  echo "elab LANES=$$lanes clean"; \
	done

# FULL-SIZE SYNTHESIS
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_TOOL) tools/synth.tcl $(CURDIR) $(ASAP7_DIR) $(BUILD)/synth 2>&1 | tee $(BUILD)/synth/synth.log
	@grep -q "^synthesis finished" $(BUILD)/synth/synth.log

.PHONY: tools-check
tools-check:
	@command -v poppy >/dev/null 2>&1 || { echo "missing: poppy (simulator)"; exit 1; }
	@command -v gatesyn >/dev/null 2>&1 || { echo "missing: gatesyn (synthesis)"; exit 1; }
