# Layout, equivalence and gate-level targets, outside CI

PNR_TOOL ?= laypnr
EQ_TOOL ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow
PDK_ROOT ?= /opt/pdk
PNR_CORES ?= 4

PNR_OUT = $(BUILD)/pnr
PNR_SYN = $(PNR_OUT)/syn
PNR_WORK = $(PNR_OUT)/flow
PNR_CONFIG := syn/pnr/config.mk
PNR_FLIST := rtl/igp_sg13g2.f
PNR_RESULTS = $(PNR_WORK)/results/ihp-sg13g2/igp_top/base
PNR_REPORTS = $(PNR_WORK)/reports/ihp-sg13g2/igp_top/base
PNR_LOGS = $(PNR_WORK)/logs/ihp-sg13g2/igp_top/base

PNR_PDK := $(PDK_ROOT)/ihp-sg13g2/libs.ref
PNR_RAM := $(SYN_RAM)
PNR_SLOW_LIBS := $(PNR_PDK)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                 $(PNR_PDK)/sg13g2_sram/lib/$(PNR_RAM)_slow_1p08V_125C.lib
PNR_LEFS := $(PNR_PDK)/sg13g2_stdcell/lef/sg13g2_tech.lef \
            $(PNR_PDK)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
            $(PNR_PDK)/sg13g2_sram/lef/$(PNR_RAM).lef

# Cells the platform keeps out of the layout, kept out of synthesis too
PNR_DONT_USE := sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

.PHONY: pnr pnr-synth pnr-check

# Synthesize for layout with the decoder copies kept apart and the inner stages for
# eqcheck, and record the digest of the RTL that synthesis read beside the netlist
PNR_DIGEST = $(PYTHON) syn/rtl_digest.py

pnr-synth:
	@rm -rf $(PNR_SYN); mkdir -p $(PNR_SYN)
	@$(PNR_DIGEST) --name pnr-synth write --flist $(PNR_FLIST) --out $(PNR_SYN)/rtl_before.sha256 > /dev/null
	@echo "pnr-synth: synthesizing igp_top with the work RAM macro"
	@$(SYN_TOOL) tools/synth.tcl top=igp_top flist=$(PNR_FLIST) sdc=syn/igp_top.sdc out=$(PNR_SYN) \
	  threads=$(PNR_CORES) $(addprefix lib=,$(PNR_SLOW_LIBS)) $(addprefix lef=,$(PNR_LEFS)) \
	  $(addprefix dont_use=,$(PNR_DONT_USE)) tie_low=sg13g2_tielo:L_LO tie_high=sg13g2_tiehi:L_HI \
	  $(addprefix keep=,$(SYN_KEEP)) stages=$(PNR_SYN)/stages \
	  > $(PNR_SYN)/synth.log 2>&1 || { tail -n 30 $(PNR_SYN)/synth.log; echo "pnr-synth: FAIL"; exit 1; }
	@mv $(PNR_SYN)/netlist.v $(PNR_SYN)/igp_top.v
	@grep "FLOW-040" $(PNR_SYN)/synth.log || true
	@$(call SYN_COPY_CHECK,pnr-synth,$(PNR_SYN),$(PNR_SYN)/synth.log,$(PNR_SYN)/igp_top.v)
	@$(PNR_DIGEST) --name pnr-synth write --flist $(PNR_FLIST) --read $(PNR_SYN)/sources.txt \
	  --netlist $(PNR_SYN)/igp_top.v --out $(PNR_SYN)/rtl.sha256
	@$(PNR_DIGEST) --name pnr-synth check --flist $(PNR_FLIST) --record $(PNR_SYN)/rtl_before.sha256
	@echo "pnr-synth: wrote $(PNR_SYN)/igp_top.v"

# Lay the netlist out under the stock flow, then judge the reports
pnr: pnr-synth
	@rm -rf $(PNR_WORK); mkdir -p $(PNR_WORK)
	@echo "pnr: layout under the flow on $(PNR_CORES) cores, log in $(PNR_WORK)/flow.log"
	@env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_WORK) FLOW_HOME=$(FLOW_HOME) \
	  PDK_ROOT=$(PDK_ROOT) IGP_NETLIST=$(CURDIR)/$(PNR_SYN)/igp_top.v \
	  OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(PNR_CORES) finish \
	  > $(PNR_WORK)/flow.log 2>&1 || { tail -n 40 $(PNR_WORK)/flow.log; echo "pnr: FAIL (flow)"; exit 1; }
	@cp $(PNR_SYN)/rtl.sha256 $(PNR_WORK)/rtl.sha256
	@$(MAKE) --no-print-directory pnr-check

# Read the flow's reports again without a new run
pnr-check:
	@$(PYTHON) tools/pnr_report.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) --results $(PNR_RESULTS)

# Gate-level simulation of the synthesized netlist, with the kit's cell models and
# the project's model of the RAM macro, timing checks off
GATE_OUT = $(BUILD)/gate
GATE_NETLIST ?= $(PNR_SYN)/igp_top.v
GATE_CELLS := $(PNR_PDK)/sg13g2_stdcell/verilog/sg13g2_udp.v \
              $(PNR_PDK)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
GATE_SIM = $(SIM_TOOL) sim -f files.f --top $(1) --seed 1 -nospecify --timescale 1ns/1ps $(2)

.PHONY: gate gate-routed gate-netlist gate-reset-x gate-reconstruct

gate: gate-reset-x gate-reconstruct

# The same two tests on the routed netlist of the last layout run
gate-routed:
	@test -f $(EQ_ROUTED) || { echo "gate-routed: FAIL (no routed netlist, run make pnr)"; exit 1; }
	@$(MAKE) --no-print-directory gate GATE_NETLIST=$(EQ_ROUTED) GATE_OUT=$(BUILD)/gate-routed

gate-netlist:
	@test -f $(GATE_NETLIST) || $(MAKE) --no-print-directory pnr-synth

# Leave reset from unknown state with every control output known
gate-reset-x: gate-netlist
	@rm -rf $(GATE_OUT)/reset_x; mkdir -p $(GATE_OUT)/reset_x
	@{ $(PYTHON) dv/scripts/flatten_f.py $(CURDIR) dv/gate/reset_x.f; \
	  for file in $(GATE_CELLS) $(abspath $(GATE_NETLIST)); do echo $$file; done; } > $(GATE_OUT)/reset_x/files.f
	@echo "gate-reset-x: $(GATE_NETLIST) from unknown state"
	@cd $(GATE_OUT)/reset_x && $(call GATE_SIM,tb_igp_reset_x) > sim.log 2>&1; rc=$$?; \
	  tail -n 5 sim.log; if [ $$rc -eq 0 ] && grep -q "TEST PASSED" sim.log; then echo "gate-reset-x: PASS"; \
	  else echo "gate-reset-x: FAIL"; exit 1; fi

# One top-level test on the netlist: enroll, reconstruct, derive and sideload
gate-reconstruct: gate-netlist
	@rm -rf $(GATE_OUT)/reconstruct; mkdir -p $(GATE_OUT)/reconstruct
	@$(PYTHON) dv/top/gen_case.py --test reconstruct --seed 1 --out $(GATE_OUT)/reconstruct
	@{ $(PYTHON) dv/scripts/flatten_f.py $(CURDIR) dv/gate/top.f; \
	  for file in $(GATE_CELLS) $(abspath $(GATE_NETLIST)); do echo $$file; done; } > $(GATE_OUT)/reconstruct/files.f
	@echo "gate-reconstruct: top_reconstruct on $(GATE_NETLIST)"
	@cd $(GATE_OUT)/reconstruct && $(call GATE_SIM,tb_igp_top,+test=reconstruct $(TOP_FILES) +watchdog=300000) \
	  > sim.log 2>&1; rc=$$?; tail -n 5 sim.log; \
	  if [ $$rc -eq 0 ] && grep -q "TEST PASSED" sim.log; then echo "gate-reconstruct: PASS"; \
	  else echo "gate-reconstruct: FAIL"; exit 1; fi

# Equivalence of the synthesized and the routed netlist with the RTL. The RAM macro
# is a box compared at its pins. Only exit 0 passes.
EQ_OUT = $(BUILD)/eq
EQ_BUDGET_S ?= 3600
EQ_ROUTED = $(PNR_RESULTS)/6_final.v

.PHONY: equiv equiv-synth equiv-routed

equiv: equiv-routed

# Write the reference of igp_top from the RTL in the tree: $(1) name, $(2) folder
define EQ_REF
	@echo "$(1): writing the reference of igp_top"
	@mkdir -p $(2)
	@$(SYN_TOOL) ref --top igp_top $(addprefix --lib ,$(PNR_SLOW_LIBS)) -f $(PNR_FLIST) \
	  -o $(2)/ref.v --findings $(2)/findings.txt > $(2)/ref.log 2>&1 \
	  || { tail -n 20 $(2)/ref.log; echo "$(1): FAIL (reference)"; exit 1; }
endef

# Check the RTL digest before a proof: $(1) name, $(2) RTL digest of the netlist. The RTL
# in the tree must match it, the synthesis stages must come from the run that made
# the netlist, and the synthesized netlist must be the one synthesis wrote.
define EQ_DIGEST_CHECK
	@$(PNR_DIGEST) --name $(1) check --flist $(PNR_FLIST) --record $(2)
	@grep ' netlist ' $(2) > /dev/null && test "$$(grep ' netlist ' $(2))" = \
	  "$$(grep ' netlist ' $(PNR_SYN)/rtl.sha256)" || { echo "$(1): FAIL (the synthesis stages \
	  come from another run than the netlist; run make pnr again)"; exit 1; }
	@$(PNR_DIGEST) --name $(1) check --flist $(PNR_FLIST) --record $(PNR_SYN)/rtl.sha256 \
	  --netlist $(PNR_SYN)/igp_top.v > /dev/null || { echo "$(1): FAIL (the synthesized netlist \
	  changed after synthesis; run make pnr again)"; exit 1; }
endef

# Job lines of each proof
EQ_SYNTH_JOB = echo "input_paths:"; \
  echo "  - ['ref/ref.v', 'ref/ref.v.boxes']"; \
  echo "  - ['net/igp_top.v', 'ref/ref.v.boxes']"; \
  echo "verilog_design1_top: 'igp_top'"; \
  echo "verilog_design2_top: 'igp_top'"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "hints: ['stages']";
EQ_ROUTED_JOB = echo "input_paths: ['synth/igp_top.v', 'net/igp_top.v']"; \
  echo "verilog_design1_top: 'igp_top'"; \
  echo "verilog_design2_top: 'igp_top'"; \
  echo "registers: paired";

# Run the checker on a job: $(1) name, $(2) variable with the job lines, $(3) RTL
# digest. The checker runs in its own folder with every input copied one folder below,
# because it refuses links and inputs beside it. The RTL digest is checked again after
# the proof, so that an edit while it runs fails too.
define EQ_RUN
	@{ $($(2)) \
	  echo "liberty_files: [$(foreach lib,$(PNR_SLOW_LIBS),'$(lib)',)]" | sed 's/,]/]/'; \
	  echo "clock: ['i_clk']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; } > $(EQ_OUT)/$(1)/job.yaml
	@cd $(EQ_OUT)/$(1) && $(EQ_TOOL) --config job.yaml > run.log 2>&1; rc=$$?; \
	  grep "Verdict" run.log | tail -n 1; \
	  if [ $$rc -ne 0 ]; then tail -n 20 run.log; echo "$(1): FAIL (exit $$rc)"; exit 1; fi
	@$(PNR_DIGEST) --name $(1) check --flist $(PNR_FLIST) --record $(3)
	@echo "$(1): PASS"
endef

# The synthesized netlist against the RTL, guided by the synthesis stages. Registers
# may be merged or moved.
equiv-synth:
	@test -f $(PNR_SYN)/igp_top.v || { echo "equiv-synth: FAIL (no netlist $(PNR_SYN)/igp_top.v)"; exit 1; }
	@test -d $(PNR_SYN)/stages || { echo "equiv-synth: FAIL (no synthesis stages)"; exit 1; }
	$(call EQ_DIGEST_CHECK,equiv-synth,$(PNR_SYN)/rtl.sha256)
	@rm -rf $(EQ_OUT)/equiv-synth; mkdir -p $(EQ_OUT)/equiv-synth/net
	$(call EQ_REF,equiv-synth,$(EQ_OUT)/equiv-synth/ref)
	@cp -r $(PNR_SYN)/stages $(EQ_OUT)/equiv-synth/stages
	@cp $(PNR_SYN)/igp_top.v $(EQ_OUT)/equiv-synth/net/igp_top.v
	@echo "equiv-synth: proving $(PNR_SYN)/igp_top.v against the RTL (budget $(EQ_BUDGET_S) s)"
	$(call EQ_RUN,equiv-synth,EQ_SYNTH_JOB,$(PNR_SYN)/rtl.sha256)

# The routed netlist against the synthesized netlist that it was laid out from,
# register by register. With equiv-synth before it, this proves the routed netlist
# against the RTL. Once the decoder was duplicated, a direct proof of the routed
# netlist against the RTL ended after 35 minutes with no relation found between the
# registers (exit 2), where this one takes about a minute.
equiv-routed: equiv-synth
	@test -f $(EQ_ROUTED) || { echo "equiv-routed: FAIL (no netlist $(EQ_ROUTED))"; exit 1; }
	$(call EQ_DIGEST_CHECK,equiv-routed,$(PNR_WORK)/rtl.sha256)
	@rm -rf $(EQ_OUT)/equiv-routed; mkdir -p $(EQ_OUT)/equiv-routed/synth $(EQ_OUT)/equiv-routed/net
	@cp $(PNR_SYN)/igp_top.v $(EQ_OUT)/equiv-routed/synth/igp_top.v
	@cp $(EQ_ROUTED) $(EQ_OUT)/equiv-routed/net/igp_top.v
	@echo "equiv-routed: proving $(EQ_ROUTED) against $(PNR_SYN)/igp_top.v (budget $(EQ_BUDGET_S) s)"
	$(call EQ_RUN,equiv-routed,EQ_ROUTED_JOB,$(PNR_WORK)/rtl.sha256)

include tools/signoff.mk
