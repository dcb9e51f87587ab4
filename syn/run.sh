#!/usr/bin/env bash
# usage: syn/run.sh BUILD_DIR [UNIT...]
set -euo pipefail

build=$1
shift
syn_dir=$(dirname "$0")
mkdir -p "$build"

# units with a netlist of their own, and the top-level glue
mapfile -t own < <(awk 'NF == 2 {print $1}' "$syn_dir/units.txt")
own+=(top)
if [ $# -gt 0 ]; then
  units=("$@")
else
  units=("${own[@]}")
fi

# A unit is synthesized again when its netlist is older than any source or synthesis script,
# and buffered again for the macro and boundary loads that abc does not see when its buffered
# netlist is older than the netlist or the buffering script.
synth_unit() {
  local unit=$1
  local dir=$build/$unit
  local newest
  newest=$(ls -t rtl/*/*.sv rtl/*/*.svh rtl/*.f "$syn_dir"/{asap7.tcl,synth.tcl,units.txt,parts.txt} | head -1)
  mkdir -p "$dir"
  if [ ! -f "$dir/netlist.v" ] || [ ! "$dir/netlist.v" -nt "$newest" ]; then
    if ! TMPDIR=/tmp yosys -q -l "$dir/synth.log" -c "$syn_dir/synth.tcl" -- rtl/full.f "$unit" \
      "$build" >/dev/null 2>&1; then
      tail -20 "$dir/synth.log"
      echo "FAIL  synth-$unit (yosys)"
      return 1
    fi
  fi
  if [ -f "$dir/buffered.v" ] && [ "$dir/buffered.v" -nt "$dir/netlist.v" ] &&
    [ "$dir/buffered.v" -nt "$syn_dir/buffer.tcl" ]; then
    echo "up to date $unit"
  else
    if ! TSN_SYN_UNIT=$unit TSN_SYN_BUILD=$build openroad -no_init -no_splash -exit \
      "$syn_dir/buffer.tcl" >"$dir/buffer.log" 2>&1; then
      tail -20 "$dir/buffer.log"
      echo "FAIL  synth-$unit (buffering)"
      return 1
    fi
    echo "synthesized $unit"
  fi

  # the glue has no clock of its own to time it alone
  if [ "$unit" = top ]; then
    return 0
  fi
  if ! TSN_SYN_UNIT=$unit TSN_SYN_BUILD=$build sta -no_init -no_splash -exit \
    "$syn_dir/unit_sta.tcl" >"$dir/unit_sta.log" 2>&1 || [ ! -s "$dir/unit_timing.txt" ]; then
    tail -20 "$dir/unit_sta.log"
    echo "FAIL  synth-$unit (unit timing)"
    return 1
  fi
  cat "$dir/unit_timing.txt"
}
export -f synth_unit
export build syn_dir
printf '%s\n' "${units[@]}" | xargs -P 2 -I{} bash -c 'synth_unit "$@"' _ {}

# timing of the whole design once every netlist is present; a single unit is timed alone
if [ $# -gt 0 ]; then
  exit 0
fi
for unit in "${own[@]}"; do
  if [ ! -f "$build/$unit/buffered.v" ]; then
    echo "FAIL  synth ($unit has no netlist, timing not run)"
    exit 1
  fi
done
if ! TSN_SYN_BUILD=$build sta -no_init -no_splash -exit "$syn_dir/sta.tcl" >"$build/sta.log" 2>&1 ||
  [ ! -s "$build/summary.txt" ]; then
  tail -20 "$build/sta.log"
  echo "FAIL  synth (timing)"
  exit 1
fi
cat "$build/summary.txt"
