# The units below jtg_stats are the same text on both sides, so they are
# black boxes here and the proof covers the top module alone.
[gold]
read_slang --keep-hierarchy -D FORMAL -I @GOLD@/rtl --top jtg_stats_contract @GOLD@/rtl/jtg_pkg.sv @GOLD@/rtl/stats/jtg_stats_pkg.sv @GOLD@/rtl/jtg_ram_1r1w.sv @GOLD@/rtl/check/jtg_checker_queue.sv @GOLD@/rtl/stats/jtg_stats_intake.sv @GOLD@/rtl/stats/jtg_stats_flow.sv @GOLD@/rtl/stats/jtg_stats_hist.sv @GOLD@/rtl/stats/jtg_stats_ports.sv @GOLD@/rtl/stats/jtg_stats.sv @GOLD@/formal/mutants/jtg_stats_contract.sv
blackbox jtg_stats_flow* jtg_stats_hist* jtg_stats_ports*
prep -top jtg_stats_contract
flatten

[gate]
read_slang --keep-hierarchy -D FORMAL -I @GATE@/rtl --top jtg_stats_contract @GATE@/rtl/jtg_pkg.sv @GATE@/rtl/stats/jtg_stats_pkg.sv @GATE@/rtl/jtg_ram_1r1w.sv @GATE@/rtl/check/jtg_checker_queue.sv @GATE@/rtl/stats/jtg_stats_intake.sv @GATE@/rtl/stats/jtg_stats_flow.sv @GATE@/rtl/stats/jtg_stats_hist.sv @GATE@/rtl/stats/jtg_stats_ports.sv @GATE@/rtl/stats/jtg_stats.sv @GOLD@/formal/mutants/jtg_stats_contract.sv
blackbox jtg_stats_flow* jtg_stats_hist* jtg_stats_ports*
prep -top jtg_stats_contract
flatten

# The receive event is taken from the ports of the wrapper, where it is
# legal: its copies inside are not cut points, and the legal cell_valid bit
# brings its driver into the partitions that read it.
[options]
insbuf off

[match jtg_stats_contract]
gold-nomatch u_stats.rx_event_i
gold-nomatch u_stats.rx_flags

[partition jtg_stats_contract]
amend legal_event

[strategy sat]
use sat
depth 5
