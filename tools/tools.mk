SIM := tools/sim
SYNTH_TOOL := gatesyn
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
BUILD ?= build

.PHONY: elab $(addprefix elab-,$(BLOCKS)) synth synth-parts synth-link synth-top synth-unit

# ELABORATION CHECK
# Every build of a block is read whole; latches, combinational loops,
# undriven and multiply driven nets are refused. A block's fragment names
# its top (ELAB_TOP_<block>), its file list (ELAB_LIST_<block>) and its
# builds (ELAB_BUILDS_<block>), one word per build with the parameters
# joined by commas.
elab: $(addprefix elab-,$(CHECK_BLOCKS))

$(addprefix elab-,$(BLOCKS)): elab-%:
	@mkdir -p $(BUILD)/elab/$*
	@set -e; for build in $(ELAB_BUILDS_$*); do \
	  echo "elab $* $$build"; \
	  log=$(BUILD)/elab/$*/$$(echo $$build | tr ',=' '__').log; \
	  $(SYNTH_TOOL) lint --top $(ELAB_TOP_$*) -G $$(echo $$build | sed 's/,/ -G /g') --rules chip --no-latches \
	    -f $(ELAB_LIST_$*) > $$log 2>&1 \
	    || { cat $$log; echo "elab $* $$build FAILED"; exit 1; }; \
	  echo "elab $* $$build clean"; \
	done

# SYNTHESIS BLOCK
# Synthesis reads the file list rtl/<block>/<block>.f and the constraints in
# syn/<block>/. BLOCK=NAME picks the block, and the CPR slice is the default.
SYNTH_BLOCK = $(if $(BLOCK),$(BLOCK),bcpr)
synth_cpr_only = $(if $(filter-out bcpr,$(SYNTH_BLOCK)),$(error $@ runs on the CPR slice only; use make synth-unit BLOCK=$(SYNTH_BLOCK) UNIT=...))

# FULL-SIZE SYNTHESIS
# The LANES 4 build, every array over 4,096 bits on macros, unit by unit from
# one script and one SDC. A unit that does not fit in memory is split along
# its own submodules, which are synthesized apart and stay black boxes in the
# unit's run. The top is synthesized with the units as black boxes, and the
# netlists are then linked and timed as one block at the slow corner.
SYNTH_UNITS := bcpr_seg_buf bcpr_int_fft bcpr_fd_mimo bcpr_theta bcpr_pilot bcpr_wiener bcpr_out bcpr_regs
SYNTH_APART := bcpr_wiener_dtable bcpr_wiener_mac
SYNTH_BOXES_bcpr_wiener := bcpr_wiener_dtable bcpr_wiener_mac
SYNTH_BOXES_bcpr_top := $(SYNTH_UNITS)
SYNTH_PARAMS_bcpr_wiener_mac :=
SYNTH_PARTS := $(SYNTH_APART) $(SYNTH_UNITS) bcpr_top
synth_params = $(if $(filter undefined,$(origin SYNTH_PARAMS_$(1))),LANES=4,$(SYNTH_PARAMS_$(1)))

synth: synth-parts synth-link

synth-parts:
	$(synth_cpr_only)
	@mkdir -p $(BUILD)/synth
	@set -e; $(foreach part,$(SYNTH_PARTS), \
	  echo "synthesis of $(part)"; \
	  $(MAKE) -s synth-unit UNIT=$(part) UNIT_PARAMS="$(call synth_params,$(part))" \
	    UNIT_BOXES="$(SYNTH_BOXES_$(part))" UNIT_APART=$(if $(filter $(part),$(SYNTH_APART)),1,0) UNIT_LINKED=1 \
	    UNIT_DIR=$(BUILD)/synth/$(part) > /dev/null \
	    || { echo "synthesis of $(part) FAILED, see $(BUILD)/synth/$(part)/synth.log"; exit 1; };)

# The link and timing of the parts already in $(BUILD)/synth. The run is
# held to SYNTH_LINK_GB of memory, so that on a shared machine it stops by
# itself rather than through the kernel's out-of-memory killer.
SYNTH_LINK_GB ?= 20
synth-link:
	$(synth_cpr_only)
	@rm -rf $(BUILD)/synth/block
	@mkdir -p $(BUILD)/synth/block
	@echo "timing of the linked block, log in $(BUILD)/synth/block/timing.log"
	@ulimit -v $$(( $(SYNTH_LINK_GB) * 1048576 )); \
	  /usr/bin/time -f "link and timing: %e s, peak %M KB" \
	  $(SYNTH_TOOL) tools/sta_block.tcl $(CURDIR) $(ASAP7_DIR) $(BUILD)/synth bcpr_top "$(SYNTH_PARTS)" \
	  > $(BUILD)/synth/block/timing.log 2>&1; \
	  if ! grep -q "^block timing finished" $(BUILD)/synth/block/timing.log; then \
	    { echo "Linked block: NOT TIMED, the link failed within $(SYNTH_LINK_GB) GB"; \
	      grep -E "^ERROR|^link and timing|signal" $(BUILD)/synth/block/timing.log; } >> $(BUILD)/synth/summary.txt; \
	    cat $(BUILD)/synth/summary.txt; exit 1; \
	  fi
	@grep "^link and timing" $(BUILD)/synth/block/timing.log >> $(BUILD)/synth/summary.txt
	@cat $(BUILD)/synth/summary.txt
	@awk '/^block worst setup slack ps / { found++; if ($$6 < 0) missed = 1 } \
	  /^failing endpoints of the linked block: / { found++; if ($$7 != 0) missed = 1 } \
	  END { exit !(found == 2 && !missed) }' $(BUILD)/synth/summary.txt \
	  || { echo "Linked block: FAILED, negative slack, failing endpoints or a figure missing"; exit 1; }

synth-top:
	$(synth_cpr_only)
	@rm -rf $(BUILD)/synth_top
	@mkdir -p $(BUILD)/synth_top
	$(SYNTH_TOOL) tools/synth.tcl $(CURDIR) $(ASAP7_DIR) $(BUILD)/synth_top bcpr_top 2 LANES=4 "" 0 0 0 "" bcpr \
	  > $(BUILD)/synth_top/synth.log 2>&1 || { tail -20 $(BUILD)/synth_top/synth.log; exit 1; }
	@grep -q "^synthesis finished" $(BUILD)/synth_top/synth.log
	@cat $(BUILD)/synth_top/summary.txt

# SYNTHESIS OF ONE UNIT
# Shared blocks take their own parameters in place of LANES, for example
# make synth-unit UNIT=bcpr_skid UNIT_PARAMS="WIDTH=773". UNIT_LINKED=1
# builds a unit as the LANES 4 block takes it, UNIT_APART=1 a submodule that
# its unit leaves as a black box. UNIT_KEEP names submodules that stay modules
# of their own, with the ports of their text. A unit of another block names
# its block, for example make synth-unit BLOCK=bceq UNIT=bceq_mimo.
# UNIT_LAYOUT=1 makes the netlist for the layout, with the block's layout
# constraints. The run fails on a negative worst or total setup slack.
UNIT ?= bcpr_theta
UNIT_PARAMS ?= LANES=4
UNIT_EFFORT ?= 2
UNIT_BOXES ?=
UNIT_STAGES ?= 0
UNIT_APART ?= 0
UNIT_LINKED ?= 0
UNIT_KEEP ?=
UNIT_LAYOUT ?= 0
UNIT_DIR ?= $(BUILD)/synth_unit/$(UNIT)
synth-unit:
	@rm -rf $(UNIT_DIR)
	@mkdir -p $(UNIT_DIR)
	/usr/bin/time -o $(UNIT_DIR)/resources.txt -f "run_time_s %e\npeak_memory_kb %M" \
	  $(SYNTH_TOOL) tools/synth.tcl $(CURDIR) $(ASAP7_DIR) $(UNIT_DIR) $(UNIT) $(UNIT_EFFORT) \
	  "$(UNIT_PARAMS)" "$(UNIT_BOXES)" "$(UNIT_STAGES)" "$(UNIT_APART)" "$(UNIT_LINKED)" "$(UNIT_KEEP)" \
	  $(SYNTH_BLOCK) "$(UNIT_LAYOUT)" > $(UNIT_DIR)/synth.log 2>&1 || { tail -20 $(UNIT_DIR)/synth.log; exit 1; }
	@grep -q "^synthesis finished" $(UNIT_DIR)/synth.log
	@grep "^Endpoint .*, from " $(UNIT_DIR)/synth.log > $(UNIT_DIR)/endpoints.txt || true
	@cat $(UNIT_DIR)/summary.txt
	@awk '$$1 == "worst_setup_slack_ps" { found++; if ($$2 != "none" && $$2 < 0) missed = 1 } \
	  $$1 == "total_negative_slack_ps" { found++; if ($$2 < 0) missed = 1 } \
	  END { exit !(found == 2 && !missed) }' $(UNIT_DIR)/summary.txt \
	  || { echo "synthesis of $(UNIT): FAILED, negative slack or a figure missing"; exit 1; }

.PHONY: tools-check
tools-check:
	@command -v poppy >/dev/null 2>&1 || { echo "missing: poppy (simulator)"; exit 1; }
	@command -v gatesyn >/dev/null 2>&1 || { echo "missing: gatesyn (synthesis)"; exit 1; }

# PLACE AND ROUTE OF THE LANES 1 BUILD
# One unit at a time (PNR_UNIT), synthesized by the script above and laid out
# by the stock flow with laypnr as its OpenROAD. make pnr-all runs every unit.
PNR_TOOL := laypnr
PNR_UNIT ?= bcpr_regs
PNR_UNITS := bcpr_regs bcpr_seg_buf bcpr_out bcpr_pilot bcpr_fd_mimo bcpr_int_fft bcpr_theta bcpr_wiener
PNR_DIR = $(BUILD)/pnr/$(PNR_UNIT)
PNR_CORES ?= 4
.PHONY: pnr pnr-all pnr-synth pnr-layout pnr-check pnr-eq pnr-gates

# The equivalence proof runs even where the sign-off check fails, so that
# a unit with a timing failure still has its netlist proved. Either failure
# fails the target.
pnr: pnr-synth pnr-layout
	@status=0; \
	  $(MAKE) -s pnr-check PNR_UNIT=$(PNR_UNIT) || status=1; \
	  $(MAKE) -s pnr-eq PNR_UNIT=$(PNR_UNIT) || status=1; \
	  exit $$status

# A unit named by PNR_EQ_BY_HIERARCHY in pnr/config.mk keeps the submodules
# that its PNR_HIER_MODULES_<unit> line names through synthesis and layout.
# The router keeps their ports and puts no new port on them.
PNR_EQ_BY_HIERARCHY ?= $(shell sed -n 's/^PNR_EQ_BY_HIERARCHY *= *//p' pnr/config.mk)
PNR_HIER_MODULES ?= $(shell sed -n 's/^PNR_HIER_MODULES_$(PNR_UNIT) *= *//p' pnr/config.mk)
PNR_HIER = $(filter $(PNR_UNIT),$(PNR_EQ_BY_HIERARCHY))

pnr-synth:
	@$(MAKE) -s synth-unit UNIT=$(PNR_UNIT) UNIT_PARAMS=LANES=1 UNIT_STAGES=1 UNIT_LAYOUT=1 UNIT_DIR=$(PNR_DIR)/synth \
	  UNIT_KEEP="$(if $(PNR_HIER),$(PNR_HIER_MODULES))" > /dev/null \
	  || { echo "synthesis of $(PNR_UNIT) FAILED, see $(PNR_DIR)/synth/synth.log"; exit 1; }

pnr-layout:
	@rm -rf $(PNR_DIR)/flow
	@mkdir -p $(PNR_DIR)/flow
	@echo "layout of $(PNR_UNIT), log in $(PNR_DIR)/flow/flow.log"
	@$(MAKE) -C $(PNR_DIR)/flow -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
	  PNR_UNIT=$(PNR_UNIT) PNR_NETLIST=$(abspath $(PNR_DIR)/synth/$(PNR_UNIT).v) PNR_REPO=$(CURDIR) \
	  OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(PNR_CORES) WORK_HOME=. \
	  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr/align_ports.tcl \
	  POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr/post_route.tcl \
	  $(if $(PNR_HIER),PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr/keep_modules.tcl) finish \
	  > $(PNR_DIR)/flow/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow/flow.log; exit 1; }

pnr-check:
	@$(PYTHON) pnr/check_layout.py $(PNR_DIR)/flow $(PNR_UNIT) > $(PNR_DIR)/signoff.txt; \
	  status=$$?; cat $(PNR_DIR)/signoff.txt; exit $$status

# The routed netlist against the RTL, with a wall-clock budget in seconds.
# A unit named by PNR_EQ_VIA_SYNTH in pnr/config.mk is proved in two links
# within the one budget: the routed netlist against the synthesized one by
# yosys and ABC (pnr/equivalence.sh), then the synthesized netlist against
# the RTL by eqcheck with the synthesis stages as hints. Both links must
# pass. Naming a unit on the command line, for example
# make pnr-eq PNR_UNIT=bcpr_regs PNR_EQ_VIA_SYNTH=bcpr_regs, runs the two
# links on any unit. A unit named by PNR_EQ_BY_HIERARCHY is proved module by
# module (tools/pnr/equivalence_hier.py): each kept module against its RTL
# with the kept modules below it as black boxes, and the unit's own top the
# same way.
EQ_BUDGET_S ?= 3600
PNR_EQ_VIA_SYNTH ?= $(shell sed -n 's/^PNR_EQ_VIA_SYNTH *= *//p' pnr/config.mk)
PNR_FINAL = $(PNR_DIR)/flow/results/asap7/$(PNR_UNIT)/base/6_final.v
pnr-eq:
ifneq ($(filter $(PNR_UNIT),$(PNR_EQ_VIA_SYNTH)),)
	@start=$$(date +%s); \
	  EQ_BUDGET_S=$(EQ_BUDGET_S) pnr/equivalence.sh $(CURDIR) $(ASAP7_DIR) $(PNR_UNIT) $(PNR_FINAL) \
	    $(PNR_DIR)/equivalence_layout $(PNR_DIR)/synth/$(PNR_UNIT).v || exit 1; \
	  left=$$(( $(EQ_BUDGET_S) - $$(date +%s) + start )); \
	  if [ $$left -lt 60 ]; then echo "equivalence of $(PNR_UNIT) FAILED, no budget left for the RTL link"; exit 1; fi; \
	  EQ_BUDGET_S=$$left tools/pnr/equivalence.sh $(CURDIR) $(ASAP7_DIR) $(PNR_UNIT) $(PNR_DIR)/synth \
	    $(PNR_DIR)/synth/$(PNR_UNIT).v $(PNR_DIR)/equivalence || exit 1; \
	  echo "equivalence of $(PNR_UNIT): routed netlist equal to the RTL through the synthesized netlist ($$(( $$(date +%s) - start )) s)"
else ifneq ($(PNR_HIER),)
	@EQ_BUDGET_S=$(EQ_BUDGET_S) $(PYTHON) tools/pnr/equivalence_hier.py $(CURDIR) $(ASAP7_DIR) $(PNR_UNIT) \
	  $(PNR_DIR)/synth $(PNR_FINAL) $(PNR_DIR)/equivalence --modules "$(PNR_HIER_MODULES)" --hints
else
	@EQ_BUDGET_S=$(EQ_BUDGET_S) tools/pnr/equivalence.sh $(CURDIR) $(ASAP7_DIR) $(PNR_UNIT) $(PNR_DIR)/synth \
	  $(PNR_FINAL) $(PNR_DIR)/equivalence
endif

# Every unit in turn; a unit that fails does not stop the others
pnr-all:
	@mkdir -p $(BUILD)/pnr
	@rm -f $(BUILD)/pnr/summary.txt
	@status=0; for unit in $(PNR_UNITS); do \
	  start=$$(date +%s); \
	  if $(MAKE) -s pnr PNR_UNIT=$$unit; then result=pass; else result=FAILED; status=1; fi; \
	  echo "$$unit $$result $$(( $$(date +%s) - start )) s" >> $(BUILD)/pnr/summary.txt; \
	done; cat $(BUILD)/pnr/summary.txt; exit $$status

# One top-level test on the synthesized LANES 1 block, from X
PNR_GATE_TEST ?= smoke_lanes1
pnr-gates:
	@for unit in $(SYNTH_UNITS); do \
	  test -f $(BUILD)/pnr/$$unit/synth/$$unit.v || $(MAKE) -s pnr-synth PNR_UNIT=$$unit || exit 1; \
	done
	@$(MAKE) -s synth-unit UNIT=bcpr_top UNIT_PARAMS=LANES=1 UNIT_BOXES="$(SYNTH_UNITS)" \
	  UNIT_DIR=$(BUILD)/pnr/bcpr_top/synth > /dev/null
	@tools/pnr/gate_sim.sh $(CURDIR) $(ASAP7_DIR) $(BUILD)/pnr $(PNR_GATE_TEST) $(BUILD)/pnr/gate_sim
