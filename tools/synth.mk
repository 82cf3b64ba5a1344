# Synthesis and corner timing

SYN_TOOL ?= gatesyn
STA ?= sta
SYN_THREADS ?= 4
SYN_EFFORT ?= medium

PDK_ROOT ?= /opt/pdk
SYN_PDK := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_CELL_LIB := $(SYN_PDK)/sg13g2_stdcell/lib/sg13g2_stdcell
SYN_RAM := RM_IHPSG13_1P_256x64_c2_bm_bist
SYN_RAM_LIB := $(SYN_PDK)/sg13g2_sram/lib/$(SYN_RAM)

# Slow corner for the build, fast corner for the netlist timing and hold.
# The RAM has no -40 C view, so its -55 C one stands in.
SYN_SLOW_LIBS := $(SYN_CELL_LIB)_slow_1p08V_125C.lib $(SYN_RAM_LIB)_slow_1p08V_125C.lib
SYN_FAST_LIBS := $(SYN_CELL_LIB)_fast_1p32V_m40C.lib $(SYN_RAM_LIB)_fast_1p32V_m55C.lib
SYN_LEFS := $(SYN_PDK)/sg13g2_stdcell/lef/sg13g2_tech.lef \
            $(SYN_PDK)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
            $(SYN_PDK)/sg13g2_sram/lef/$(SYN_RAM).lef

SYN_OUT = $(BUILD)/syn

# Clock gates the full design must keep, one per gated unit
SYN_NUM_CG := $(shell sed -n 's/^ *localparam int unsigned NUM_CG = \([0-9]*\);.*/\1/p' rtl/pkg/igp_pkg.sv)

# Single units reported by cells, flip-flops and area, each as INSTANCE=MODULE. Every
# unit of igp_top but the small ones (alert, entropy, clock gates) is kept whole, so
# that the report by module gives its own figures.
SYN_UNITS := u_regs=igp_regs u_wram=igp_wram u_keystream=igp_keystream u_puf_seq=igp_puf_seq \
             u_enroll=igp_enroll u_encoder=igp_encoder u_helper=igp_helper u_keccak=igp_keccak \
             u_vault=igp_vault u_pka=igp_pka
SYN_UNIT_MODULES := $(foreach unit,$(SYN_UNITS),$(word 2,$(subst =, ,$(unit))))

# Modules kept whole, so that the two decoder copies stay apart and the reported units
# keep their own cells
SYN_KEEP := igp_dec_pair igp_rm_dec igp_gmd $(SYN_UNIT_MODULES)

# The two copies of the decoder pair, each as NAME=instances, and the pair itself
SYN_COPIES := A=u_pair.u_rm_a,u_pair.u_gmd_a B=u_pair.u_rm_b,u_pair.u_gmd_b
SYN_PAIR := u_pair

# Instances whose worst paths in and out are reported: the top-two tracker of each
# decoder copy, the RO front end and the public-key engine
SYN_REPORT_IN := u_pair.u_rm_a.u_top_two u_pair.u_rm_b.u_top_two u_puf_seq.u_ro u_pka

# Input pins of the work RAM macro
SYN_MACRO := u_wram.u_ram.u_macro
SYN_MACRO_PINS := $(SYN_MACRO)/A_ADDR*,$(SYN_MACRO)/A_DIN*,$(SYN_MACRO)/A_BM*,$(SYN_MACRO)/A_MEN,$(SYN_MACRO)/A_WEN,$(SYN_MACRO)/A_REN

# Paths between the engine and the units it is wired to: the register front end, the
# Keccak unit, the entropy port and the work RAM macro. The engine's requests reach no
# register of the work RAM wrapper, only the macro's pins.
SYN_PKA_PEERS := u_regs u_keccak u_entropy
SYN_PKA_PATHS := u_pka:u_pka $(foreach peer,$(SYN_PKA_PEERS),$(peer):u_pka u_pka:$(peer)) \
                 $(SYN_MACRO):u_pka u_pka:$(SYN_MACRO_PINS)

# Register paths reported as FROM:TO,TO, a target with a / being pins of an instance:
# the RO pair sum adder, from the head of the sums into the sums and the total, and the
# engine's paths
SYN_REPORT_PATH := u_puf_seq.u_ro.sum_r:u_puf_seq.u_ro.sum_r,u_puf_seq.u_ro.total_r $(SYN_PKA_PATHS)

# Setup margin of the engine's paths before layout, reported and not judged, and its
# inner path by the layout estimate, which has a section of its own only while the
# engine is kept whole
SYN_PKA_MARGIN := 1.25
SYN_REPORT_OPTIONS := $(if $(filter igp_pka,$(SYN_UNIT_MODULES)),--estimate-module u_pka=igp_pka) \
                      --margin u_pka=$(SYN_PKA_MARGIN)

# Modules of one copy, and of the pair, for the report by module
SYN_COPY_MODULES := igp_rm_dec,igp_gmd
SYN_PAIR_MODULE := igp_dec_pair

# Judge the copies in one netlist: $(1) target, $(2) folder of the netlist and reports,
# $(3) log, $(4) netlist
SYN_COPY_CHECK = $(PYTHON) tools/copy_report.py --name $(1) --netlist $(or $(4),$(2)/netlist.v) \
  --record $(2)/registers.tsv --log $(3) $(addprefix --copy ,$(SYN_COPIES)) --own $(SYN_PAIR) \
  --modules $(2)/cells_by_module.txt --copy-modules $(SYN_COPY_MODULES) --own-module $(SYN_PAIR_MODULE) \
  $(addprefix --unit ,$(SYN_UNITS))

# One run: $(1) target, $(2) top, $(3) file list, $(4) SDC, $(5) instances to report on, $(6) defines,
# $(7) options of the report, $(8) modules to keep, $(9) register paths to report on
SYN_WORDS = top=$(2) sdc=$(4) threads=$(SYN_THREADS) effort=$(SYN_EFFORT) $(addprefix lef=,$(SYN_LEFS)) \
            $(addprefix report_in=,$(5)) $(addprefix define=,$(6)) $(foreach path,$(9),'report_path=$(path)')

define SYN_FLOW
	@rm -rf $(SYN_OUT)/$(2); mkdir -p $(SYN_OUT)/$(2)
	@echo "$(1): synthesizing $(2) at the slow corner ($(SYN_THREADS) threads)"
	@$(SYN_TOOL) tools/synth.tcl $(SYN_WORDS) flist=$(3) out=$(SYN_OUT)/$(2)/slow \
	  $(addprefix lib=,$(SYN_SLOW_LIBS)) $(addprefix keep=,$(8)) > $(SYN_OUT)/$(2)/synth.log 2>&1 \
	  || { tail -n 30 $(SYN_OUT)/$(2)/synth.log; echo "$(1): FAIL (synthesis)"; exit 1; }
	@echo "$(1): timing the netlist at the fast corner"
	@$(SYN_TOOL) tools/synth.tcl $(SYN_WORDS) netlist=$(SYN_OUT)/$(2)/slow/netlist.v out=$(SYN_OUT)/$(2)/fast \
	  $(addprefix lib=,$(SYN_FAST_LIBS)) > $(SYN_OUT)/$(2)/fast.log 2>&1 \
	  || { tail -n 30 $(SYN_OUT)/$(2)/fast.log; echo "$(1): FAIL (fast corner)"; exit 1; }
	@echo "$(1): checking hold at the fast corner"
	@STA_LIBS="$(SYN_FAST_LIBS)" STA_NETLIST=$(SYN_OUT)/$(2)/slow/netlist.v STA_TOP=$(2) STA_SDC=$(4) \
	  STA_OUT=$(SYN_OUT)/$(2)/hold $(STA) -no_init -no_splash -exit syn/sta_corner.tcl \
	  > $(SYN_OUT)/$(2)/hold.log 2>&1 \
	  || { tail -n 30 $(SYN_OUT)/$(2)/hold.log; echo "$(1): FAIL (hold)"; exit 1; }
	$(if $(8),@$(call SYN_COPY_CHECK,$(1),$(SYN_OUT)/$(2)/slow,$(SYN_OUT)/$(2)/synth.log); \
	  echo $$? > $(SYN_OUT)/$(2)/copies.rc)
	@$(PYTHON) tools/synth_report.py --name $(1) --dir $(SYN_OUT)/$(2) $(addprefix --instance ,$(5)) \
	  $(foreach path,$(9),--path '$(path)') $(7)
	$(if $(8),@exit $$(cat $(SYN_OUT)/$(2)/copies.rc))
endef

.PHONY: synth synth-rmdec synth-copies synth-units

# Full design with the work RAM macro and the library clock gates. No input port may
# reach an output port through logic alone.
synth:
	$(call SYN_FLOW,synth,igp_top,rtl/igp_sg13g2.f,syn/igp_top.sdc,$(SYN_REPORT_IN),,\
	  --clock-gates $(SYN_NUM_CG) $(SYN_REPORT_OPTIONS),$(SYN_KEEP),$(SYN_REPORT_PATH))

# RM decoder alone, for the top-two tracker
synth-rmdec:
	$(call SYN_FLOW,synth-rmdec,igp_rm_dec,rtl/rmdec/rmdec.f,syn/igp_rm_dec.sdc,u_top_two,,--clock-gates 0)

# Show that the copy check catches a merge: two copies of one accumulator on the same
# inputs must fail it when built flat, and pass when the copy module is kept whole
SYN_CASE := dv/tests/cases/copies

synth-copies:
	@rm -rf $(SYN_OUT)/copies; mkdir -p $(SYN_OUT)/copies
	@for keep in "" igp_copy_unit; do \
	  mode=$${keep:+kept}; mode=$${mode:-flat}; \
	  echo "synth-copies: building the case $$mode"; \
	  $(SYN_TOOL) tools/synth.tcl top=igp_copy_pair flist=$(SYN_CASE)/copies.f sdc=$(SYN_CASE)/copies.sdc \
	    out=$(SYN_OUT)/copies/$$mode lib=$(SYN_CELL_LIB)_slow_1p08V_125C.lib $${keep:+keep=$$keep} \
	    > $(SYN_OUT)/copies/$$mode.log 2>&1 || { tail -n 20 $(SYN_OUT)/copies/$$mode.log; \
	    echo "synth-copies: FAIL (synthesis)"; exit 1; }; \
	  $(PYTHON) tools/copy_report.py --name synth-copies-$$mode --netlist $(SYN_OUT)/copies/$$mode/netlist.v \
	    --record $(SYN_OUT)/copies/$$mode/registers.tsv --log $(SYN_OUT)/copies/$$mode.log \
	    --copy A=u_copy_a --copy B=u_copy_b > $(SYN_OUT)/copies/$$mode.txt; echo $$? > $(SYN_OUT)/copies/$$mode.rc; \
	  cat $(SYN_OUT)/copies/$$mode.txt | head -n 8; \
	done
	@grep -q "of copy B is merged into u_copy_a" $(SYN_OUT)/copies/flat.txt && test $$(cat $(SYN_OUT)/copies/flat.rc) -eq 1 \
	  || { echo "synth-copies: FAIL (the flat build was not refused for a merge)"; exit 1; }
	@test $$(cat $(SYN_OUT)/copies/kept.rc) -eq 0 || { echo "synth-copies: FAIL (the kept build was refused)"; exit 1; }
	@echo "synth-copies: PASS (a merge is refused, kept copies pass)"

# Cells, flip-flops and area of each unit from the report by module of the last make
# synth, beside those of another make synth given as LABEL=FOLDER (the folder that holds
# its cells_by_module.txt). It builds nothing.
SYN_UNITS_TABLE := igp_rm_dec igp_gmd igp_dec_pair $(SYN_UNIT_MODULES)
SYN_UNITS_LABEL ?= current
SYN_UNITS_COMPARE ?=

# Units that the RTL of a compared run does not have yet, each as LABEL:MODULE. Such a
# unit must then be missing from that report.
SYN_UNITS_ABSENT ?=

synth-units:
	@$(PYTHON) tools/unit_report.py --name synth-units --report $(SYN_UNITS_LABEL)=$(SYN_OUT)/igp_top/slow \
	  $(addprefix --report ,$(SYN_UNITS_COMPARE)) $(addprefix --absent ,$(SYN_UNITS_ABSENT)) --top igp_top \
	  $(addprefix --module ,$(SYN_UNITS_TABLE))
