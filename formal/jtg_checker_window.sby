[tasks]
window32
window64
window128

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
window32: read_slang -D FORMAL -I . --top jtg_checker_window_harness -G WINDOW=32 jtg_pkg.sv jtg_checker_window.sv jtg_checker_window_props.sv jtg_checker_window_harness.sv
window64: read_slang -D FORMAL -I . --top jtg_checker_window_harness -G WINDOW=64 jtg_pkg.sv jtg_checker_window.sv jtg_checker_window_props.sv jtg_checker_window_harness.sv
window128: read_slang -D FORMAL -I . --top jtg_checker_window_harness -G WINDOW=128 jtg_pkg.sv jtg_checker_window.sv jtg_checker_window_props.sv jtg_checker_window_harness.sv
prep -top jtg_checker_window_harness

[files]
../rtl/jtg_pkg.sv
../rtl/check/jtg_checker_window.sv
jtg_props.svh
jtg_checker_window_props.sv
jtg_checker_window_harness.sv
