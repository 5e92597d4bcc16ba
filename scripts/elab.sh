#!/usr/bin/env bash
# Read one build into Yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
filelist="$1"
log="$2"
export TMPDIR=/tmp

# The SRAM macro is a black box from the platform's Liberty view; its
# simulation model is not part of the design.
macro_lib="${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib"
test -f "$macro_lib" || { echo "missing $macro_lib"; exit 1; }

defines=$( (grep -E '^\+define\+' "$filelist" || true) | sed -e 's/^+define+/-D /' | tr '\n' ' ')
sources=$(grep -E '^rtl/' "$filelist" | grep -v '/models/' | tr '\n' ' ')

yosys -q -l "$log" -p "
  read_liberty -lib $macro_lib
  read_slang -Irtl $defines $sources --top lkb_top
  hierarchy -check -top lkb_top
  proc
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  opt_clean
  check -assert -noinit
" >/dev/null

echo "elab $(basename "$filelist"): clean"
