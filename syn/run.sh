#!/usr/bin/env bash
# Synthesize one design on ASAP7 and time it at the slow corner
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: syn/run.sh DESIGN [NAME=VALUE ...]" >&2
  exit 2
fi

design=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
build_root=${SYNTH_BUILD:-$root/build/synth}
mkdir -p "$build_root"
build_root=$(cd "$build_root" && pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}

# Use the wrapper where the design has interface ports
wrapper=$root/syn/wrappers/sk_syn_${design#sk_}.sv
top=$design
extra=()
if [ -f "$wrapper" ]; then
  top=sk_syn_${design#sk_}
  extra=("$wrapper")
fi

# Name the run after the design and any parameter override
name=$design
params=()
for assignment in "$@"; do
  params+=("${assignment%%=*}" "${assignment#*=}")
  name=${name}_${assignment%%=*}${assignment#*=}
done
work=$build_root/$name

# Reuse a run whose sources and settings are unchanged
if [ -z "${SYNTH_FORCE:-}" ] && [ -f "$work/summary.json" ] &&
  python3 "$root/syn/summary.py" stale "$work/summary.json" >/dev/null; then
  echo "synth: $name is up to date, reusing its figures (set SYNTH_FORCE=1 to run again)"
  python3 "$root/syn/summary.py" table "$work/summary.json"
  exit 0
fi

rm -rf "$work"
mkdir -p "$work"
commit=$(git -C "$root" describe --always --dirty --abbrev=7)
log=$work/run.log
started=$(date +%s)
echo "synth: $name, top $top, in ${work#"$root"/}"

# Flatten the source list
python3 "$root/syn/flist.py" rtl/sk_top.f --root "$root" --extra "${extra[@]}" \
  >"$work/sources.txt"

# Fingerprint the sources as they are read
{
  cat "$work/sources.txt"
  printf '%s\n' "$root"/syn/config.mk "$root"/syn/constraint.sdc "$root"/syn/canonicalize.tcl \
    "$root"/syn/sta.tcl
} | xargs sha256sum >"$work/sources.sha256"

# Run the flow's synthesis step
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
if [ "$TERM" = dumb ]; then
  export TERM=xterm
fi
flow_args=(
  -f "$flow_home/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work"
  SK_DESIGN="$top"
  SK_SOURCES="$work/sources.txt"
  SK_PARAMS="${params[*]}"
  NUM_CORES=1
  YOSYS_EXE="$(command -v yosys)"
  OPENROAD_EXE="$(command -v openroad)"
  OPENSTA_EXE="$(command -v sta)"
)
if ! (cd "$work" && make "${flow_args[@]}" synth) >"$log" 2>&1; then
  echo "synth: $name failed in the flow, see ${log#"$root"/}" >&2
  tail -n 20 "$log" >&2
  exit 1
fi
synth_seconds=$(($(date +%s) - started))

# Time the netlist, setup at the slow corner and hold at the fast one
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
flow_variable() {
  (cd "$work" && make --no-print-directory "${flow_args[@]}" "print-$1") | sed -n "s/^$1: //p"
}
wc_libs=$(flow_variable WC_LIB_FILES)
bc_libs=$(flow_variable BC_LIB_FILES)
memory_limit=$(flow_variable SYNTH_MEMORY_MAX_BITS)
if [ -z "$wc_libs" ] || [ -z "$bc_libs" ]; then
  echo "synth: $name, the flow gave no Liberty files for WC and BC" >&2
  exit 1
fi
echo "synth: $name synthesized in ${synth_seconds} s, timing it"
if ! SK_TOP="$top" SK_NETLIST="$results/1_2_yosys.v" SK_WC_LIBS="$wc_libs" SK_BC_LIBS="$bc_libs" \
  SK_SDC="$root/syn/constraint.sdc" SK_REPORTS="$work" \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1; then
  echo "synth: $name failed in STA, see ${work#"$root"/}/sta.log" >&2
  tail -n 20 "$work/sta.log" >&2
  exit 1
fi

# Record the figures for the table
python3 "$root/syn/summary.py" record --name "$name" --commit "$commit" --stat "$reports/synth_stat.txt" \
  --timing "$work/timing.txt" --synth-seconds "$synth_seconds" \
  --total-seconds $(($(date +%s) - started)) --started "$started" --memory-limit "$memory_limit" \
  --design-json "$results/mem.json" --hashes "$work/sources.sha256" >"$work/summary.json"
python3 "$root/syn/summary.py" table "$work/summary.json"
