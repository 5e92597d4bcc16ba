#!/usr/bin/env bash
# Read one build into Yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
filelist="$1"
log="$2"
export TMPDIR=/tmp

yosys -q -l "$log" -p "
  read_slang -Irtl -F $filelist --top lkb_top
  hierarchy -check -top lkb_top
  proc
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  flatten
  opt_clean
  check -assert -noinit
" >/dev/null

echo "elab $(basename "$filelist"): clean"
