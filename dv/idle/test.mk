# Idle power: flop toggles over an idle window, from Verilator toggle coverage
TESTS += idle
idle_TOP    := tb_igp_idle
idle_FLIST  := rtl/igp.f dv/idle/tb.f
idle_ARGS   := +toggle_file=idle_toggle.dat

# Cover signals of any width, and force in the wide toggle counter fix. Precompiled
# headers are turned off because the forced include must come first, and the model
# is compiled at -O0 because the build takes far longer than the short run.
idle_VFLAGS := --coverage-toggle --coverage-max-width 1048576 $(CURDIR)/dv/idle/idle.vlt \
  $(CURDIR)/dv/idle/cov_ctrl.cpp -CFLAGS "-include $(CURDIR)/dv/idle/toggle_fix.h" \
  -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Count the toggles of the run above, which this check always starts first
PYTESTS += idle_power
idle_power_CMD = $(PYTHON) dv/idle/count_toggles.py $(BUILD)/idle/idle_toggle.dat \
  --flist $(BUILD)/idle/files.f --top $(idle_TOP) --workdir $(BUILD)/idle_power/tree \
  --verilator $(VERILATOR) --scope $(idle_TOP).u_dut --clock $(idle_TOP).clk \
  --cycles 10000 --probe $(idle_TOP).wide_probe --limit 0.05 --exclude-module igp_ram_sp \
  --require-unit u_pka

py-idle_power: $(if $(TEST_GRAPH),vlt-idle,run-idle)
