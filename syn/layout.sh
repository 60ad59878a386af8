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
run_flow() {
  if ! (cd "$work" && make "${flow_args[@]}" "$@") >>"$work/flow.log" 2>&1; then
    echo "layout: $name failed in the flow after $(($(date +%s) - started)) s, see $work/flow.log" >&2
    tail -n 20 "$work/flow.log" >&2
    exit 1
  fi
}

# Synthesize first, because the die is sized from the netlist
: >"$work/flow.log"
run_flow synth
netlist=$work/results/asap7/$top/base/1_2_yosys.v
stat=$work/reports/asap7/$top/base/synth_stat.txt

# Count the top-level pins, bus bits included
pins=$(awk -v top="$top" '
  $1 == "module" { inside = ($2 == top || index($2, top "(") == 1) }
  inside && $1 ~ /^(input|output|inout)$/ {
    width = 1
    if (match($0, /\[[0-9]+:[0-9]+\]/)) {
      split(substr($0, RSTART + 1, RLENGTH - 2), range, ":")
      width = range[1] - range[2]
      width = (width < 0 ? -width : width) + 1
    }
    count += width
  }
  $1 == "endmodule" { inside = 0 }
  END { print count + 0 }' "$netlist")
if [ "$pins" -eq 0 ]; then
  echo "layout: found no pins of $top in $netlist" >&2
  exit 1
fi

# Size the die for the pins
# Pins go on two layers at each edge (M4 and M6 left and right, M5 and M7 top
# and bottom), 48 and 64 nm track pitch. Every pin keeps three free tracks to
# its neighbour on its own layer, and the perimeter gets a tenth more for the
# corners. Pins on M4 and M5 alone made the die of sk_regs 168 um wide, and
# the detailed router, whose memory grows with the die area, held 7.9 GB
# before a fifth of its first pass. Where the cells need more room at the
# configured utilization, the flow sizes the die as before.
pin_tracks=4
area=$(awk '/Chip area/ { value = $NF } END { print value + 0 }' "$stat")
utilization=$(sed -n 's/^export CORE_UTILIZATION ?= *//p' "$root/syn/config.mk")

# Spread the cells of the larger units
# Hold repair after the clock tree adds a buffer chain to every input that
# reaches a flop through a few cells (see repair.tcl). On sk_bt_walker at 40%
# and 0.60 that added 13,951 buffers, and the chains piled up beside the input
# pins so that global routing overflowed there. sk_queue_mgr took 38,905 and
# did not fit its rows. The other units take 30% and 0.50 from syn/config.mk,
# and sk_regs routes clean at 35% and 0.52.
case $design in
  sk_regs)
    utilization=35
    flow_args+=(CORE_UTILIZATION="$utilization" PLACE_DENSITY=0.52)
    ;;
  sk_queue_mgr)
    utilization=25
    flow_args+=(CORE_UTILIZATION="$utilization" PLACE_DENSITY=0.45)
    ;;
esac
if [ -z "$utilization" ] || [ "$area" = 0 ]; then
  echo "layout: no cell area in $stat or no CORE_UTILIZATION in syn/config.mk" >&2
  exit 1
fi
read -r side cell_side < <(awk -v pins="$pins" -v tracks="$pin_tracks" \
  -v area="$area" -v utilization="$utilization" 'BEGIN {
    per_micron = 4 * (1 / 0.048 + 1 / 0.064) / tracks
    side = 1.1 * pins / per_micron
    side = (side == int(side) ? side : int(side) + 1)
    print side, sqrt(area * 100 / utilization) + 2 }')
if awk -v side="$side" -v cell="$cell_side" 'BEGIN { exit !(side > cell) }'; then
  flow_args+=(CORE_UTILIZATION= DIE_AREA="0 0 $side $side" CORE_AREA="1 1 $((side - 1)) $((side - 1))")
  echo "layout: $pins pins need a die of $side um side, cells $area um2"
else
  # Spread the pins over the edge of the larger die, up to 16 tracks apart
  pin_tracks=$(awk -v pins="$pins" -v side="$cell_side" 'BEGIN {
    tracks = int(4 * (1 / 0.048 + 1 / 0.064) * side / (1.1 * pins))
    print (tracks < 4 ? 4 : (tracks > 16 ? 16 : tracks)) }')
  echo "layout: $pins pins need $side um of die side, less than the cells need, so the die is sized from $area um2 of cells at $utilization% and the pins are $pin_tracks tracks apart"
fi
flow_args+=(IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7"
  PLACE_PINS_ARGS="-min_distance $pin_tracks -min_distance_in_tracks")

run_flow "$target"
echo "layout: $name reached $target in $(($(date +%s) - started)) s"

# Report the figures of the stage reached
stage=finish
if [ "$target" != finish ]; then
  stage=grt
fi
python3 "$root/syn/layout_report.py" "$work" --top "$top" --stage "$stage"
