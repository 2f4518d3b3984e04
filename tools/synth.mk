# Synthesis at the slow ASAP7 corner with the RAM macros of the layout build

ASAP7_DIR     ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS     = $(ASAP7_DIR)/lib/NLDM
SYNTH_MACROS  := fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256
SYNTH_CELLS   := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                 SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LIBS     = $(SYNTH_CELLS:%=$(ASAP7_LIBS)/asap7sc7p5t_%) $(SYNTH_MACROS:%=$(ASAP7_LIBS)/%.lib)
SYNTH_LEFS     = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                 $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                 $(SYNTH_MACROS:%=$(ASAP7_DIR)/lef/%.lef)
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT  ?= medium
SYNTH_MEMORY_BITS ?= 4096
# 1 keeps the units as modules, so that size.rpt counts cells by unit; its timing is not the figure
SYNTH_UNITS   ?= 0

# Synthesis of one block: $(call synthesize,top,file list,output folder,more words)
synthesize = $(SYNTHESIS) tools/synth.tcl top=$(1) filelist=$(2) out=$(3) \
  sdc=syn/ikr_synth.sdc libs="$(SYNTH_LIBS)" lefs="$(SYNTH_LEFS)" threads=$(SYNTH_THREADS) \
  effort=$(SYNTH_EFFORT) memory_bits=$(SYNTH_MEMORY_BITS) $(4) > $(3).log 2>&1 \
  || { tail -n 30 $(3).log; echo "synthesis of $(1) failed, log in $(3).log"; exit 1; }

# Timing of a synthesized block with fan-out buffers: $(call synth_timing,top,output folder)
synth_timing = IKR_TOP=$(1) IKR_NETLIST=$(2)/$(1).v IKR_SDC=syn/ikr.sdc IKR_OUT=$(2) \
  IKR_LIBS="$(SYNTH_LIBS)" IKR_LEFS="$(SYNTH_LEFS)" \
  $(ROUTER) -exit syn/ikr_synth_timing.tcl > $(2)/timing.log 2>&1 \
  || { tail -n 30 $(2)/timing.log; echo "timing of $(1) failed, log in $(2)/timing.log"; exit 1; }

.PHONY: synth synth-timing synth-files

synth-files:
	@for file in $(SYNTH_LIBS) $(SYNTH_LEFS); do \
	  test -f $$file || { echo "missing PDK file: $$file"; exit 1; }; done

# Timing and reports of the netlist of make synth
define synth_reports
@$(call synth_timing,ikr_top,$(BUILD)/synth/ikr_top)
@cat $(BUILD)/synth/ikr_top/summary.rpt $(BUILD)/synth/ikr_top/timing.rpt
@grep -q '^worst_setup_slack -\?[0-9]' $(BUILD)/synth/ikr_top/timing.rpt \
  || { echo "no slack in timing.rpt"; exit 1; }
@grep -q '^clock_gates [1-9]' $(BUILD)/synth/ikr_top/timing.rpt \
  && grep -q '^clock_gate_setup_slack -\?[0-9]' $(BUILD)/synth/ikr_top/timing.rpt \
  && grep -q '^clock_gate_hold_slack -\?[0-9]' $(BUILD)/synth/ikr_top/timing.rpt \
  || { echo "no timed clock gate in timing.rpt"; exit 1; }
@cat $(BUILD)/synth/ikr_top/watched.rpt $(BUILD)/synth/ikr_top/units.rpt $(BUILD)/synth/ikr_top/size.rpt
endef

synth: tools-check-synth synth-files
	@mkdir -p $(BUILD)/synth
	@echo "synth ikr_top"
	@$(call synthesize,ikr_top,syn/ikr_layout.f,$(BUILD)/synth/ikr_top,units=$(SYNTH_UNITS))
	@python3 syn/ikr_units.py $(if $(filter 1,$(SYNTH_UNITS)),,--registers-only) \
	  $(BUILD)/synth/ikr_top/ikr_top.v > $(BUILD)/synth/ikr_top/size.rpt
	$(synth_reports)

# The timing step of make synth alone, on the netlist that make synth left
synth-timing: tools-check-synth synth-files
	@test -f $(BUILD)/synth/ikr_top/ikr_top.v -a -f $(BUILD)/synth/ikr_top/summary.rpt \
	  -a -f $(BUILD)/synth/ikr_top/size.rpt || { echo "no netlist of make synth"; exit 1; }
	$(synth_reports)

# Place and route of each unit under the stock flow, then equivalence of the routed netlist
# make pnr runs every unit of syn/units.mk, PNR_JOBS at a time, and fails if any misses; make
# pnr-NAME runs one unit (NAME without the ikr_ prefix). The port clocks of the constraints follow the clock
# tree from the floorplan hook on, in the mode of each corner that syn/ikr_scenes.tcl makes.
include syn/units.mk

PNR_JOBS ?= 3

# The flow's own make runs without our flags, because its rules are not safe under -j or -k
PNR_FLOW = MAKEFLAGS= POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(1)/orfs OPENROAD_EXE=$$(command -v $(ROUTER)) \
  NUM_CORES=$(JOBS) IKR_BLOCK=$(2) IKR_NETLIST=$(1)/synth/$(2).v IKR_SYN_DIR=$(CURDIR)/syn
pnr_params = $(if $(filter $(1),$(IKR_REDUCED_UNITS)),Cfg=$(IKR_REDUCED_CFG))

.PHONY: pnr

pnr: tools-check-pnr synth-files
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(IKR_UNITS:ikr_%=pnr-%); \
	status=$$?; python3 syn/ikr_pnr_check.py $(IKR_UNITS:%=$(abspath $(BUILD))/pnr/%/signoff.rpt) \
	  && test $$status -eq 0

pnr-%: UNIT = ikr_$*
pnr-%: DIR = $(abspath $(BUILD))/pnr/ikr_$*
pnr-%: RESULTS = $(DIR)/orfs/results/asap7/ikr_$*/base
pnr-%: REPORTS = $(DIR)/orfs/reports/asap7/ikr_$*/base
pnr-%: tools-check-pnr synth-files
	@test -f $(FLOW_HOME)/Makefile || { echo "missing flow: FLOW_HOME"; exit 1; }
	@rm -rf $(DIR) && mkdir -p $(DIR)
	@date +%s > $(DIR)/start
	@echo "synth $(UNIT) $(call pnr_params,$(UNIT))"
	@$(call synthesize,$(UNIT),syn/ikr_layout.f,$(DIR)/synth,$(addprefix params=,$(call pnr_params,$(UNIT))))
	@cp $(DIR)/synth/summary.rpt $(DIR)/signoff.rpt
	@echo "layout $(UNIT)"
	@$(call PNR_FLOW,$(DIR),$(UNIT)) finish > $(DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(DIR)/flow.log; echo "wall_s $$(( $$(date +%s) - $$(cat $(DIR)/start) ))" >> $(DIR)/signoff.rpt; exit 1; }
	@$(call PNR_FLOW,$(DIR),$(UNIT)) run RUN_SCRIPT=$(CURDIR)/syn/ikr_signoff.tcl RUN_LOG_NAME_STEM=ikr_signoff \
	  > $(DIR)/signoff.log 2>&1 || { tail -n 30 $(DIR)/signoff.log; exit 1; }
	@cat $(REPORTS)/ikr_signoff.rpt >> $(DIR)/signoff.rpt
	@echo "equivalence $(UNIT)"
	@mkdir -p $(DIR)/eq/ref $(DIR)/eq/net
	@$(SYNTHESIS) ref --top $(UNIT) $(addprefix -G ,$(call pnr_params,$(UNIT))) $(SYNTH_LIBS:%=--lib %) \
	  -f syn/ikr_layout.f -o $(DIR)/eq/ref/ref.v --findings $(DIR)/eq/ref/findings.txt \
	  > $(DIR)/eq/ref.log 2>&1 || { tail -n 30 $(DIR)/eq/ref.log; exit 1; }
	@cp $(RESULTS)/6_final.v $(DIR)/eq/net/net.v
	@cp -r $(DIR)/synth/stages $(DIR)/eq/stages
	@printf '%s\n' \
	  "input_paths:" "  - ['ref/ref.v', 'ref/ref.v.boxes']" "  - ['net/net.v', 'ref/ref.v.boxes']" \
	  "verilog_design1_top: '$(UNIT)'" "verilog_design2_top: '$(UNIT)'" \
	  "liberty_files: [$(shell echo $(SYNTH_LIBS) | sed 's/ /, /g')]" \
	  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk']" \
	  "hints: ['stages']" "budget_wall_s: 3600" \
	  "report_json: 'report.json'" "log_file: 'eqcheck.log'" > $(DIR)/eq/job.yaml
	@cd $(DIR)/eq && $(EQUIVALENCE) --config job.yaml > run.log 2>&1; \
	  echo "equivalence_exit $$?" >> $(DIR)/signoff.rpt
	@echo "wall_s $$(( $$(date +%s) - $$(cat $(DIR)/start) ))" >> $(DIR)/signoff.rpt
	@python3 syn/ikr_pnr_check.py $(DIR)/signoff.rpt

# Synthesis of one unit as make pnr-NAME does it, without layout, so that the netlists of two
# revisions can be compared byte for byte
synth-unit-%: tools-check-synth synth-files
	@mkdir -p $(BUILD)/synth-unit
	@echo "synth ikr_$* $(call pnr_params,ikr_$*)"
	@$(call synthesize,ikr_$*,syn/ikr_layout.f,$(BUILD)/synth-unit/ikr_$*,$(addprefix params=,$(call pnr_params,ikr_$*)))
	@cat $(BUILD)/synth-unit/ikr_$*/summary.rpt

# Gate-level runs of the netlist of make synth, with the PDK's cell models and without their
# timing checks; the memories run on the project's own macro models
GATE_DIR     = $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/synth/ikr_top/ikr_top.v
GATE_CELLS   = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_TEST    ?= traffic_host
GATE_SEED    ?= 21
GATE_THREADS ?= 1
GATE_SIM     = $(SIMULATOR) sim --timescale 1ns/1ps --threads $(GATE_THREADS) -nospecify \
  -f dv/gate/files.f $(GATE_CELLS) $(GATE_DIR)/ikr_top_netlist.v

.PHONY: gate-netlist gate-reset gate-traffic

gate-netlist: tools-check-test $(GATE_DIR)/ikr_top_netlist.v
	@test -n "$(GATE_CELLS)" || { echo "missing cell models in $(ASAP7_DIR)/verilog/stdcell"; exit 1; }

$(GATE_NETLIST):
	@echo "missing netlist $@: run make synth first"; exit 1

# The renamed copy is made again only when the netlist changes, so that runs can share it
$(GATE_DIR)/ikr_top_netlist.v: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@sed '0,/^module ikr_top(/s//module ikr_top_netlist(/' $< > $@.tmp
	@grep -q '^module ikr_top_netlist(' $@.tmp || { echo "no module ikr_top in $<"; exit 1; }
	@mv $@.tmp $@

gate-reset: gate-netlist
	@echo "gate-level reset from X"
	@$(GATE_SIM) dv/gate/ikr_gate_reset_tb.sv --top ikr_gate_reset_tb > $(GATE_DIR)/reset.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/reset.log; exit 1; }
	@grep '^MEASURE' $(GATE_DIR)/reset.log
	@grep -q '^TEST gate_reset PASSED$$' $(GATE_DIR)/reset.log \
	  || { tail -n 30 $(GATE_DIR)/reset.log; exit 1; }
	@echo "PASS gate_reset"

gate-traffic: gate-netlist
	@echo "gate-level $(GATE_TEST), seed $(GATE_SEED)"
	@$(GATE_SIM) -f dv/tb/files.f --top ikr_tb --seed $(GATE_SEED) +test=$(GATE_TEST) \
	  > $(GATE_DIR)/$(GATE_TEST).log 2>&1 || { tail -n 30 $(GATE_DIR)/$(GATE_TEST).log; exit 1; }
	@grep -q '^TEST $(GATE_TEST) PASSED$$' $(GATE_DIR)/$(GATE_TEST).log \
	  && ! grep -q 'FAILED' $(GATE_DIR)/$(GATE_TEST).log \
	  || { tail -n 30 $(GATE_DIR)/$(GATE_TEST).log; exit 1; }
	@echo "PASS $(GATE_TEST) on the netlist"
