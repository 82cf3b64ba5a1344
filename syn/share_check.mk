# Gated share nets in the synthesized, layout and routed netlists, outside CI

PDK_ROOT ?= /opt/pdk
SHARE_OUT = $(BUILD)/share_check
SHARE_JOBS ?= 3
SHARE_PDK = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SHARE_LIBS = $(SHARE_PDK)/sg13g2_sram/lib/$(SYN_RAM)_slow_1p08V_125C.lib \
             $(SHARE_PDK)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SHARE_ARGS = --flist rtl/igp_sg13g2.f $(addprefix --lib ,$(SHARE_LIBS))

# The netlists of make synth, make pnr-synth and make pnr, as LABEL=PATH
SHARE_NETLISTS = synth=$(SYN_OUT)/igp_top/slow/netlist.v pnr-synth=$(PNR_SYN)/igp_top.v routed=$(EQ_ROUTED)

# Nets marked in the RTL, which the layout leaves as synthesis wrote them
export IGP_SHARE_MARKS = $(CURDIR)/$(PNR_OUT)/share_marks.txt

.PHONY: share-check share-marks

pnr: share-marks

# The script runs inside Yosys, which reads its arguments after the --
share-marks:
	@mkdir -p $(PNR_OUT)/share_marks
	@yosys -q -l $(PNR_OUT)/share_marks/yosys.log -y syn/share_check.py -- $(SHARE_ARGS) \
	  --marks $(IGP_SHARE_MARKS) --work $(PNR_OUT)/share_marks

share-check:
	@mkdir -p $(SHARE_OUT)
	@yosys -q -l $(SHARE_OUT)/rtl.log -y syn/share_check.py -- $(SHARE_ARGS) \
	  $(addprefix --netlist ,$(SHARE_NETLISTS)) --work $(SHARE_OUT) --jobs $(SHARE_JOBS)
