#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$root/build/eqy
jobs=${NUM_CORES:-$(nproc)}
limit=${EQY_TIMEOUT:-900}
export TMPDIR=/tmp

for tool in eqy sby yosys yosys-abc timeout python3; do
  command -v "$tool" > /dev/null || { echo "error: $tool is not on PATH" >&2; exit 1; }
done

cd "$root"
mkdir -p "$build"
summary=$build/summary.txt
: > "$summary"
failed=0
start_all=$(date +%s)

# rows marked equivalent and their proofs
proofs=$(python3 formal/eqy/mutant.py --proofs) || failed=1

report() {
  printf '%-10s %-6s %-34s %5ss\n' "$1" "$2" "${3#formal/eqy/}" "$4" | tee -a "$summary"
  [[ $1 == PASS ]] || failed=1
}

while read -r row file config; do
  [[ -n $row ]] || continue
  begin=$(date +%s)

  # The config reads the gate from this path, so a config that reads the
  # product twice would pass without the row applied.
  gate=build/eqy/gates/$row/$(basename "$file")
  rm -rf "${build:?}/$row" "$build/${row}"_* "$build/gates/$row"
  if ! grep -q "$gate" "$config"; then
    echo "error: $config does not read $gate" >&2
    report "ERROR" "$row" "$config" 0
    continue
  fi
  if ! python3 formal/eqy/mutant.py "$row" "$gate"; then
    report "LINE GONE" "$row" "$config" 0
    continue
  fi

  # eqy and sby return zero only for a pass, and timeout ends the whole process group
  status=PASS
  case $config in
    *.eqy)
      code=0
      timeout -k 30 "$limit" eqy -f -j "$jobs" -d "$build/$row" "$config" > "$build/$row.log" 2>&1 || code=$?
      if ((code == 124 || code == 137)); then
        status=TIMEOUT
      elif ((code != 0)) || [[ ! -f $build/$row/PASS ]]; then
        status=ERROR
        for word in FAIL UNKNOWN; do
          [[ ! -f $build/$row/$word ]] || status=$word
        done
      fi
      ;;
    *.sby)
      code=0
      timeout -k 30 "$limit" sby -f -j "$jobs" --prefix "$build/$row" "$config" > "$build/$row.log" 2>&1 || code=$?
      if ((code == 124 || code == 137)); then
        status=TIMEOUT
      else
        for task in $(sby --dumptasks "$config"); do
          task_status=ERROR
          [[ -f $build/${row}_$task/status ]] && read -r task_status _ < "$build/${row}_$task/status"
          [[ $task_status == PASS ]] || status=$task_status
        done
        ((code == 0)) || [[ $status != PASS ]] || status=ERROR
      fi
      ;;
  esac
  report "$status" "$row" "$config" "$(($(date +%s) - begin))"
done <<< "$proofs"

echo "total $(($(date +%s) - start_all))s" | tee -a "$summary"
if [[ $failed != 0 ]]; then
  echo "error: an equivalence proof of the mutant table did not pass, see $build" >&2
  exit 1
fi
