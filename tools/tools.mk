# Tool bindings for the make targets; everything that names the team's tools lives here

SIM := tools/sim
SYNTH_TOOL := gatesyn
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
BUILD ?= build

.PHONY: elab synth synth-top synth-unit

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
# The LANES 4 build, every array over 4,096 bits on macros, unit by unit from
# one script and one SDC. The whole block in one run needs more memory than
# the 24 GB machine has (synth-top).
SYNTH_UNITS := bcpr_seg_buf bcpr_int_fft bcpr_fd_mimo bcpr_theta bcpr_pilot bcpr_wiener bcpr_out bcpr_regs
synth:
	@mkdir -p $(BUILD)/synth
	@set -e; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) -s synth-unit UNIT=$$unit UNIT_PARAMS=LANES=4 UNIT_DIR=$(BUILD)/synth/$$unit > /dev/null \
	    || { echo "synthesis of $$unit FAILED, see $(BUILD)/synth/$$unit/synth.log"; exit 1; }; \
	done
	@for unit in $(SYNTH_UNITS); do paste -s -d ' ' $(BUILD)/synth/$$unit/summary.txt; done \
	  | tee $(BUILD)/synth/summary.txt

synth-top:
	@rm -rf $(BUILD)/synth_top
	@mkdir -p $(BUILD)/synth_top
	$(SYNTH_TOOL) tools/synth.tcl $(CURDIR) $(ASAP7_DIR) $(BUILD)/synth_top bcpr_top 2 LANES=4 \
	  > $(BUILD)/synth_top/synth.log 2>&1 || { tail -20 $(BUILD)/synth_top/synth.log; exit 1; }
	@grep -q "^synthesis finished" $(BUILD)/synth_top/synth.log
	@cat $(BUILD)/synth_top/summary.txt

# SYNTHESIS OF ONE UNIT
# Shared blocks take their own parameters in place of LANES, for example
# make synth-unit UNIT=bcpr_skid UNIT_PARAMS="WIDTH=773".
UNIT ?= bcpr_theta
UNIT_PARAMS ?= LANES=4
UNIT_EFFORT ?= 2
UNIT_DIR ?= $(BUILD)/synth_unit/$(UNIT)
synth-unit:
	@rm -rf $(UNIT_DIR)
	@mkdir -p $(UNIT_DIR)
	$(SYNTH_TOOL) tools/synth.tcl $(CURDIR) $(ASAP7_DIR) $(UNIT_DIR) $(UNIT) $(UNIT_EFFORT) \
	  $(UNIT_PARAMS) > $(UNIT_DIR)/synth.log 2>&1 || { tail -20 $(UNIT_DIR)/synth.log; exit 1; }
	@grep -q "^synthesis finished" $(UNIT_DIR)/synth.log
	@grep "^Endpoint .*, from " $(UNIT_DIR)/synth.log > $(UNIT_DIR)/endpoints.txt || true
	@cat $(UNIT_DIR)/summary.txt

.PHONY: tools-check
tools-check:
	@command -v poppy >/dev/null 2>&1 || { echo "missing: poppy (simulator)"; exit 1; }
	@command -v gatesyn >/dev/null 2>&1 || { echo "missing: gatesyn (synthesis)"; exit 1; }
