[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
prove: depth 4

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_cmd_queue.sv igp_result_queue.sv queue_order_harness.sv --top queue_order_harness
prep -top queue_order_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/regs/igp_cmd_queue.sv
rtl/regs/igp_result_queue.sv
formal/queue_order/queue_order_harness.sv
