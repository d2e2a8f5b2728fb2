#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/formal
jobs=${NUM_CORES:-$(nproc)}
export TMPDIR=/tmp

for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 boolector verilator; do
  command -v "$tool" > /dev/null || { echo "error: $tool is not on PATH" >&2; exit 1; }
done

# The harnesses compile through ccache where it is installed, so that the
# Verilator runtime is compiled once for all of them.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
fi

mkdir -p "$build"
summary=$build/summary.txt
: > "$summary"
failed=0
start_all=$(date +%s)

# reduced package for the scheduler retry proof
# The constants are rewritten in a copy of the package, and each rewrite is
# checked, so a renamed constant stops the run instead of proving the
# full-size design under the reduced name.
reduced=$build/reduced
mkdir -p "$reduced"
sed -e 's/^\(  localparam int NUM_PARTITIONS = \)16;/\14;/' \
  -e 's/^\(  localparam int NUM_ENGINES = \)8;/\12;/' \
  -e 's/^\(  localparam int MAX_ENTRIES = \)128;/\116;/' \
  "$root/rtl/common/mbst_pkg.sv" > "$reduced/mbst_pkg.sv"
for constant in "NUM_PARTITIONS = 4" "NUM_ENGINES = 2" "MAX_ENTRIES = 16"; do
  grep -q "localparam int $constant;" "$reduced/mbst_pkg.sv" || {
    echo "error: the reduced package lacks $constant" >&2
    exit 1
  }
done

# proofs
# Every task is its own sby run, and the tasks and the simulations below share
# one pool of jobs, so that a long task never holds back the others. sby
# returns non-zero for a failed, unknown or timed-out task, and every task
# leaves its status word in its own work folder.
cd "$root/formal"
proofs=()
for config in *.sby; do
  for task in $(sby --dumptasks "$config"); do
    proofs+=("${config%.sby} $task")
  done
done

throttle() {
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n || true
  done
}

# The tasks of one configuration share its status database, which sby -f
# would delete under the running tasks, so the folders are removed here.
for entry in "${proofs[@]}"; do
  read -r name task <<< "$entry"
  rm -rf "${build:?}/$name" "${build:?}/${name}_$task"
done
for entry in "${proofs[@]}"; do
  read -r name task <<< "$entry"
  throttle
  sby --prefix "$build/$name" "$name.sby" "$task" > "$build/${name}_$task.log" 2>&1 &
done

# the same properties in Verilator
# Each harness runs under a random testbench, with the parameters of its proof
# tasks. The free queue environment breaks the queue's own checks on its
# environment on purpose, so that run leaves the unit's assertion block out.
pkg=$root/rtl/common/mbst_pkg.sv
sched_rtl=(
  "$root/rtl/common/mbst_ram_1p.sv" "$root/rtl/common/mbst_ram_1r1w.sv"
  "$root/rtl/sched/mbst_sched_window.sv" "$root/rtl/sched/mbst_sched_eval.sv"
  "$root/rtl/sched/mbst_sched_slots.sv" "$root/rtl/sched/mbst_sched_record.sv"
  "$root/rtl/sched/mbst_sched.sv"
)
part_rtl=(
  "$root/rtl/common/mbst_sync.sv" "$root/rtl/part/mbst_part_channel.sv" "$root/rtl/part/mbst_part.sv"
)
queue_sources=(
  "$root/rtl/common/mbst_ram_1r1w.sv" "$root/rtl/regs/mbst_result_queue.sv"
  "$root/formal/mbst_formal_queue_token.sv"
)
regs_sources=("${queue_sources[@]}" "$root/rtl/regs/mbst_regs.sv")
bridge_rtl=(
  "$root/rtl/common/mbst_sync.sv" "$root/rtl/common/mbst_reset_sync.sv"
  "$root/rtl/jtag/mbst_jtag_bridge_tck.sv" "$root/rtl/jtag/mbst_jtag_bridge_core.sv"
)
dump_rtl=(
  "$root/rtl/common/mbst_ram_1r1w.sv" "$root/rtl/dump/mbst_dump_fifo.sv" "$root/rtl/dump/mbst_dump_axi.sv"
  "$root/rtl/dump/mbst_dump.sv"
)
tap_rtl=(
  "$root/rtl/common/mbst_sync.sv" "$root/rtl/common/mbst_reset_sync.sv"
  "$root/rtl/jtag/mbst_jtag_tap.sv" "$root/rtl/jtag/mbst_jtag_dr.sv" "$root/rtl/jtag/mbst_jtag_bridge_tck.sv"
)
simulations=(
  "result_queue contract|mbst_formal_result_queue_tb||${queue_sources[*]}"
  "result_queue free|mbst_formal_result_queue_tb|-GCONTRACT_ENV=0 +define+SYNTHESIS|${queue_sources[*]}"
  "slot_watchdog|mbst_formal_slot_watchdog_tb||$root/rtl/fault/mbst_slot_watchdog.sv"
  "clk_capture safety|mbst_formal_clk_capture_tb|-GCHECK_TIMEOUT=0|$root/rtl/clk/mbst_clk_capture.sv"
  "clk_capture timeout|mbst_formal_clk_capture_tb||$root/rtl/clk/mbst_clk_capture.sv"
  "clk_capture progress|mbst_formal_clk_capture_tb|-GTIMEOUT_CYCLES=9 -GDONE_BEHAVES=1 -GDONE_DELAY=3|$root/rtl/clk/mbst_clk_capture.sv"
  "part_channel online|mbst_formal_part_channel_tb||$root/rtl/part/mbst_part_channel.sv"
  "part_channel offline|mbst_formal_part_channel_tb|-GONLINE_EN=0|$root/rtl/part/mbst_part_channel.sv"
  "part online|mbst_formal_part_tb||${part_rtl[*]}"
  "part offline|mbst_formal_part_tb|-GONLINE_EN=0|${part_rtl[*]}"
  "regs|mbst_formal_regs_tb||${regs_sources[*]}"
  "regs debug|mbst_formal_regs_tb|-GDEBUG_PORT=1|${regs_sources[*]}"
  "sched_eval|mbst_formal_sched_eval_tb||$root/rtl/sched/mbst_sched_eval.sv"
  "sched|mbst_formal_sched_tb||${sched_rtl[*]}"
  "jtag_bridge|mbst_formal_jtag_bridge_tb|-GCHECK_TRST=0|${bridge_rtl[*]}"
  "jtag_bridge trst|mbst_formal_jtag_bridge_tb||${bridge_rtl[*]}"
  "jtag_tap|mbst_formal_jtag_tap_tb||${tap_rtl[*]}"
  "jtag_tap idcode|mbst_formal_jtag_tap_tb|-GIDCODE=32'h2BAD5A43|${tap_rtl[*]}"
  "dump|mbst_formal_dump_tb|-Wno-WIDTHTRUNC|${dump_rtl[*]}"
)
# The simulations are built and run side by side with the proofs, and their
# lines are printed in list order once all have finished.
simulate() {
  local label=$1 top=$2 options=$3 sources=$4
  local harness=${top%_tb}
  local work=$build/sim/${label// /_}
  local begin status
  begin=$(date +%s)
  status=PASS
  mkdir -p "$work"
  rm -f "$work.result"
  # shellcheck disable=SC2086
  if ! verilator --binary --assert --timing -Wall -Wno-UNUSEDPARAM -j 1 $options \
      --top-module "$top" --Mdir "$work" -o sim \
      "$root/rtl/lint/verilator.vlt" "$pkg" $sources "$root/formal/$harness.sv" "$root/formal/$top.sv" > "$work.log" 2>&1; then
    status=ERROR
  elif ! "$work/sim" +verilator+seed+1 >> "$work.log" 2>&1; then
    status=FAIL
  fi
  printf '%-8s %-14s %-26s %5ss\n' "$status" "verilator" "$label" "$(($(date +%s) - begin))" \
    > "$work.result"
}

for entry in "${simulations[@]}"; do
  IFS='|' read -r label top options sources <<< "$entry"
  throttle
  simulate "$label" "$top" "$options" "$sources" &
done
wait

for entry in "${proofs[@]}"; do
  read -r name task <<< "$entry"
  status_file=$build/${name}_$task/status
  if [[ -f $status_file ]]; then
    read -r status _ seconds < "$status_file"
  else
    status=ERROR
    seconds=0
  fi
  printf '%-8s %-14s %-26s %5ss\n' "$status" "$name" "$task" "$seconds" | tee -a "$summary"
  [[ $status == PASS ]] || failed=1
done

for entry in "${simulations[@]}"; do
  IFS='|' read -r label _ <<< "$entry"
  result=$build/sim/${label// /_}.result
  if [[ -f $result ]]; then
    line=$(< "$result")
  else
    line=$(printf '%-8s %-14s %-26s %5ss' ERROR verilator "$label" 0)
  fi
  echo "$line" | tee -a "$summary"
  [[ $line == PASS* ]] || failed=1
done

echo "total $(($(date +%s) - start_all))s" | tee -a "$summary"
if [[ $failed != 0 ]]; then
  echo "error: a formal task or its simulation did not pass, see $build" >&2
  exit 1
fi
