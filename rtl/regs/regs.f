rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/regs/igp_cmd_queue.sv
rtl/regs/igp_result_queue.sv
rtl/regs/igp_apb_regs.sv
rtl/regs/igp_dispatch_pkg.sv
rtl/regs/igp_window_check.sv
rtl/regs/igp_dispatch_seq.sv
rtl/regs/igp_dispatch_attest.sv
rtl/regs/igp_dispatch.sv
rtl/regs/igp_regs.sv
