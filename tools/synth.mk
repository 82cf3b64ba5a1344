# Synthesis and corner timing

SYN_TOOL ?= gatesyn
STA ?= sta
SYN_THREADS ?= 4

PDK_ROOT ?= /opt/pdk
SYN_PDK := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_CELL_LIB := $(SYN_PDK)/sg13g2_stdcell/lib/sg13g2_stdcell
SYN_RAM := RM_IHPSG13_1P_512x64_c2_bm_bist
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

# One run: $(1) target, $(2) top, $(3) file list, $(4) SDC, $(5) instances to report on, $(6) defines
SYN_WORDS = top=$(2) sdc=$(4) threads=$(SYN_THREADS) $(addprefix lef=,$(SYN_LEFS)) \
            $(addprefix report_in=,$(5)) $(addprefix define=,$(6))

define SYN_FLOW
	@rm -rf $(SYN_OUT)/$(2); mkdir -p $(SYN_OUT)/$(2)
	@echo "$(1): synthesizing $(2) at the slow corner ($(SYN_THREADS) threads)"
	@$(SYN_TOOL) tools/synth.tcl $(SYN_WORDS) flist=$(3) out=$(SYN_OUT)/$(2)/slow \
	  $(addprefix lib=,$(SYN_SLOW_LIBS)) > $(SYN_OUT)/$(2)/synth.log 2>&1 \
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
	@$(PYTHON) tools/synth_report.py --name $(1) --dir $(SYN_OUT)/$(2) $(addprefix --instance ,$(5)) $(7)
endef

.PHONY: synth synth-rmdec

# Full design with the work RAM macro and the library clock gates. Reset alone may reach
# an output port, and only the APB ready and error.
synth:
	$(call SYN_FLOW,synth,igp_top,rtl/igp_sg13g2.f,syn/igp_top.sdc,u_rm_dec.u_top_two u_puf_seq.u_ro,,\
	  --clock-gates $(SYN_NUM_CG) --port-path i_rst_n:o_pready --port-path i_rst_n:o_pslverr)

# RM decoder alone, for the top-two tracker
synth-rmdec:
	$(call SYN_FLOW,synth-rmdec,igp_rm_dec,rtl/rmdec/rmdec.f,syn/igp_rm_dec.sdc,u_top_two,,--clock-gates 0)
