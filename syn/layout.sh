#!/usr/bin/env bash
# Lay out one design on ASAP7 with the stock flow
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: syn/layout.sh DESIGN [NAME=VALUE ...]" >&2
  exit 2
fi

design=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
build_root=${LAYOUT_BUILD:-$root/build/layout}
mkdir -p "$build_root"
build_root=$(cd "$build_root" && pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}
target=${LAYOUT_TARGET:-finish}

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
mkdir -p "$work"
echo "layout: $name, top $top, up to $target, in $work"
git -C "$root" describe --always --dirty --abbrev=7 >"$work/commit.txt"

# Flatten the source list
python3 "$root/syn/flist.py" rtl/sk_top.f --root "$root" --extra "${extra[@]}" \
  >"$work/sources.txt"

# Run the flow with the synthesis settings and constraints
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
  NUM_CORES="${NUM_CORES:-2}"
  YOSYS_EXE="$(command -v yosys)"
  OPENROAD_EXE="$(command -v openroad)"
  OPENSTA_EXE="$(command -v sta)"
)

# Start from a netlist of syn/run.sh when one is given, since its settings are the same
if [ -n "${LAYOUT_NETLIST:-}" ]; then
  flow_args+=(SYNTH_NETLIST_FILES="$(cd "$(dirname "$LAYOUT_NETLIST")" && pwd)/$(basename "$LAYOUT_NETLIST")")
  echo "layout: starting from $LAYOUT_NETLIST"
fi

started=$(date +%s)
if ! (cd "$work" && make "${flow_args[@]}" "$target") >"$work/flow.log" 2>&1; then
  echo "layout: $name failed in the flow after $(($(date +%s) - started)) s, see $work/flow.log" >&2
  tail -n 20 "$work/flow.log" >&2
  exit 1
fi
echo "layout: $name reached $target in $(($(date +%s) - started)) s"

# Report the figures of the stage reached
stage=finish
if [ "$target" != finish ]; then
  stage=grt
fi
python3 "$root/syn/layout_report.py" "$work" --top "$top" --stage "$stage"
