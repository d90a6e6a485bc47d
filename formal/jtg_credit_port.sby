[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top jtg_credit_port jtg_pkg.sv jtg_credit_port.sv jtg_credit_port_props.sv
prep -top jtg_credit_port

[files]
../rtl/jtg_assert.svh
../rtl/jtg_pkg.sv
../rtl/jtg_credit_port.sv
jtg_props.svh
jtg_credit_port_props.sv
