#!/usr/bin/env bash
# The team simulator's command lines, called by dv/runner.py (path in
# JTG_SIM_TEAM, set by tools/tools.mk).
#
#   sim_team.sh name
#   sim_team.sh version
#   sim_team.sh build DIR FILELIST TOP [-GNAME=VALUE ..]
#       elaborate only, with assertions, to check the design builds
#   sim_team.sh run DIR FILELIST TOP SEED [-GNAME=VALUE ..] [+PLUSARG ..]
#       run cocotb: the caller sets COCOTB_TEST_MODULES, COCOTB_TOPLEVEL,
#       COCOTB_RESULTS_FILE, PYGPI_PYTHON_BIN and GPI_USERS. The simulator
#       exits 0 when a cocotb test fails, so the caller reads the results file.
#
# DIR is the build folder of the configuration; the run starts in the
# current folder. The top runs in two states from a random start drawn from
# SEED, or in four states from X where JTG_TWO_STATE=0. Where JTG_NETLIST is
# set the design is a netlist, and the cell models' timing is left out.
set -euo pipefail

sim=poppy
gate=()
[[ -n ${JTG_NETLIST:-} ]] && gate=(-nospecify)
usage() { echo "usage: $0 name|version|build DIR FILELIST TOP ..|run DIR FILELIST TOP SEED .." >&2; exit 2; }
[[ $# -ge 1 ]] || usage
cmd=$1
shift
case $cmd in
  name)
    echo "$sim"
    ;;
  version)
    "$sim" --version
    ;;
  build)
    [[ $# -ge 3 ]] || usage
    dir=$1 flist=$2 top=$3
    shift 3
    mkdir -p "$dir/cache"
    exec "$sim" sim --lint-only -f "$flist" --top "$top" --timescale 1ns/1ps \
      "${gate[@]}" --cache "$dir/cache" "$@"
    ;;
  run)
    [[ $# -ge 4 ]] || usage
    dir=$1 flist=$2 top=$3 seed=$4
    shift 4
    vpi=$("${PYGPI_PYTHON_BIN:?PYGPI_PYTHON_BIN is not set}" -m cocotb_tools.config --lib-name-path vpi icarus)
    start=(--two-state="random:$seed" --two-state-module "$top")
    # the tests read it to know whether unknown values can appear
    export JTG_TWO_STATE=${JTG_TWO_STATE:-1}
    [[ $JTG_TWO_STATE == 0 ]] && start=()
    mkdir -p "$dir/cache"
    # the first failed assertion ends the run, as it does on Verilator, so a
    # test that waits on a broken design fails there and does not time out
    exec "$sim" sim -f "$flist" --top "$top" --timescale 1ns/1ps --seed "$seed" \
      "${start[@]}" "${gate[@]}" --stop-after-errors 1 --cache "$dir/cache" -vpi "$vpi" "$@"
    ;;
  *)
    usage
    ;;
esac
