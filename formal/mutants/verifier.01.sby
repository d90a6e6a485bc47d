[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top jtg_verifier_latency gate_pkg.sv gate.sv
rename jtg_verifier_latency jtg_verifier_latency_mutant
read_slang -D FORMAL -I . --top jtg_verifier_latency_equiv jtg_pkg.sv jtg_verifier_latency.sv jtg_verifier_latency_equiv.sv
prep -top jtg_verifier_latency_equiv

[files]
@GOLD@/rtl/jtg_assert.svh
@GOLD@/rtl/jtg_pkg.sv
@GOLD@/rtl/jtg_verifier_latency.sv
@GOLD@/formal/mutants/jtg_verifier_latency_equiv.sv
gate_pkg.sv @GATE@/rtl/jtg_pkg.sv
gate.sv @GATE@/rtl/jtg_verifier_latency.sv
