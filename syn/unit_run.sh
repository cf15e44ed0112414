#!/bin/bash
# trial synthesis and timing of one unit
#   syn/unit_run.sh TOP "Name value ..." [TAG]
# results go to build/syn/TAG/TOP (TAG defaults to "small")
set -e

top=$1
params=$2
tag=${3:-small}
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/syn/$tag/$top

test -n "$FLOW_HOME" || { echo "FLOW_HOME is not set"; exit 1; }
mkdir -p "$out"
export BTM_ROOT=$root BTM_TOP=$top BTM_PARAMS="$params" BTM_OUT=$out TMPDIR=/tmp

yosys -q -l "$out/yosys.log" -c "$root/syn/unit_synth.tcl" > "$out/yosys.out" 2>&1 ||
  { echo "$top: synthesis failed, see $out/yosys.log"; exit 1; }
sta -no_init -exit "$root/syn/unit_timing.tcl" > "$out/sta.log" 2>&1 ||
  { echo "$top: timing failed, see $out/sta.log"; exit 1; }

echo "$top [$params]"
cat "$out/timing.txt"
grep "Chip area" "$out/stat.txt"
