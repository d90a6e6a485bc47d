[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top jtg_checker_queue -G DEPTH=4 -G WIDTH=4 jtg_ram_1r1w.sv jtg_checker_queue.sv jtg_checker_queue_props.sv
prep -top jtg_checker_queue

[files]
../rtl/jtg_assert.svh
../rtl/jtg_ram_1r1w.sv
../rtl/check/jtg_checker_queue.sv
jtg_props.svh
jtg_checker_queue_props.sv
