[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top jtg_sched_profile_equiv jtg_pkg.sv jtg_sched_pkg.sv jtg_ram_1r1w.sv jtg_sched_profile.sv jtg_sched_profile_mutant.sv jtg_sched_profile_equiv.sv
prep -top jtg_sched_profile_equiv
memory_map

[files]
@GOLD@/rtl/jtg_assert.svh
@GOLD@/rtl/jtg_pkg.sv
@GOLD@/rtl/sched/jtg_sched_pkg.sv
@GOLD@/rtl/jtg_ram_1r1w.sv
@GOLD@/rtl/sched/jtg_sched_profile.sv
@GOLD@/formal/mutants/jtg_sched_profile_mutant.sv
@GOLD@/formal/mutants/jtg_sched_profile_equiv.sv
gate.sv @GATE@/rtl/sched/jtg_sched_profile.sv
