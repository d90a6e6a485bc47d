[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top jtg_verifier -G PORT=1 -G NUM_PORTS=2 -G FLOWS_PER_PORT=64 jtg_pkg.sv jtg_cell_pkg.sv jtg_builder_pkg.sv jtg_verifier_popcount.sv jtg_verifier_latency.sv jtg_verifier.sv jtg_verifier_props.sv
prep -top jtg_verifier
async2sync

[files]
../rtl/jtg_assert.svh
../rtl/jtg_pkg.sv
../rtl/jtg_cell_pkg.sv
../rtl/jtg_builder_pkg.sv
../rtl/jtg_verifier_popcount.sv
../rtl/jtg_verifier_latency.sv
../rtl/jtg_verifier.sv
jtg_props.svh
jtg_verifier_props.sv
