#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration check of one build
# ============================================================================
# usage: elab.sh <file list> <top> "<-Gname=value ...>" <log>
set -euo pipefail
flist=$1
top=$2
params=$3
log=$4

# Latches are found after proc; check -assert fails on combinational loops,
# undriven and multiply driven nets.
yosys -q -l "$log" -p "
  read_slang -f $flist --top $top $params
  hierarchy -top $top
  proc
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  flatten
  opt_clean
  check -assert
" >/dev/null
echo "elab $top ($flist $params): clean"
