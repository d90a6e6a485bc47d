[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL -I . --top jtg_slowpath -G NUM_PORTS=2 -G FLOWS_PER_PORT=2 jtg_pkg.sv jtg_checker_pkg.sv jtg_fifo.sv jtg_slowpath.sv jtg_slowpath_props.sv
prep -top jtg_slowpath

[files]
../rtl/jtg_assert.svh
../rtl/jtg_pkg.sv
../rtl/check/jtg_checker_pkg.sv
../rtl/jtg_fifo.sv
../rtl/check/jtg_slowpath.sv
jtg_props.svh
jtg_slowpath_props.sv
