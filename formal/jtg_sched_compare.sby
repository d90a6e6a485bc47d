[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top jtg_sched_compare_props jtg_pkg.sv jtg_sched_pkg.sv jtg_sched_compare_props.sv
prep -top jtg_sched_compare_props

[files]
../rtl/jtg_pkg.sv
../rtl/sched/jtg_sched_pkg.sv
jtg_sched_compare_props.sv
