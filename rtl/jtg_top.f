+incdir+rtl
rtl/jtg_pkg.sv
rtl/jtg_cell_pkg.sv
rtl/jtg_regs_pkg.sv
rtl/jtg_builder_pkg.sv
rtl/check/jtg_checker_pkg.sv
rtl/stats/jtg_stats_pkg.sv
rtl/sched/jtg_sched_pkg.sv
rtl/jtg_reset_sync.sv
rtl/jtg_fifo.sv
rtl/jtg_ram_1r1w.sv
rtl/jtg_run_cycle.sv
rtl/jtg_prefix_adder.sv
rtl/jtg_timebase_event.sv
rtl/jtg_timebase.sv
rtl/jtg_credit_port.sv
rtl/jtg_credit.sv
rtl/sched/jtg_sched_wheel.sv
rtl/sched/jtg_sched_queue.sv
rtl/sched/jtg_sched_links.sv
rtl/sched/jtg_sched_purge.sv
rtl/sched/jtg_sched_hold.sv
rtl/sched/jtg_sched_order.sv
rtl/sched/jtg_sched_select.sv
rtl/sched/jtg_sched_gap.sv
rtl/sched/jtg_sched_fields.sv
rtl/sched/jtg_sched_table.sv
rtl/sched/jtg_sched_form.sv
rtl/sched/jtg_sched_profile.sv
rtl/sched/jtg_sched_slip.sv
rtl/sched/jtg_sched_run.sv
rtl/sched/jtg_sched_commit.sv
rtl/sched/jtg_sched.sv
rtl/jtg_builder.sv
rtl/jtg_verifier_popcount.sv
rtl/jtg_verifier_latency.sv
rtl/jtg_verifier.sv
rtl/check/jtg_checker_window.sv
rtl/check/jtg_checker_lost.sv
rtl/check/jtg_checker_queue.sv
rtl/check/jtg_checker.sv
rtl/check/jtg_slowpath.sv
rtl/stats/jtg_stats_intake.sv
rtl/stats/jtg_stats_flow.sv
rtl/stats/jtg_stats_hist.sv
rtl/stats/jtg_stats_ports.sv
rtl/stats/jtg_stats.sv
rtl/jtg_control_axil.sv
rtl/jtg_control_table.sv
rtl/jtg_control.sv
rtl/jtg_top.sv
