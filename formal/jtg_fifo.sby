[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top jtg_fifo -G DEPTH=4 -G WIDTH=4 jtg_fifo.sv jtg_fifo_props.sv
prep -top jtg_fifo

[files]
../rtl/jtg_assert.svh
../rtl/jtg_fifo.sv
jtg_props.svh
jtg_fifo_props.sv
