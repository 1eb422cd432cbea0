#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail

filelist=$1
top=$2
out=$3
mkdir -p "$out"
log="$out/yosys.log"

# Check once, after removing unused cells, because read_slang already returns the design as one module
echo "elab: $filelist"
yosys -q -l "$log" -p "
  read_slang -Irtl --unroll-limit=1000000 -f $filelist --top $top
  hierarchy -check -top $top
  proc
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  stat
" > /dev/null

# Require the check verdict and the statistics, so a silent early exit fails
if ! grep -q "Found and reported 0 problems" "$log" || ! grep -q "Printing statistics" "$log"; then
  echo "elab: $filelist has no clean check verdict in $log" >&2
  exit 1
fi
echo "elab: $filelist clean ($(grep -m1 -E '^ +[0-9]+ cells$' "$log" | tr -s ' '))"
