#!/usr/bin/env bash
# Run the formal proofs
set -u -o pipefail

work=${1:?usage: run_formal.sh WORK_DIR [TIMEOUT_SECONDS]}
limit=${2:-240}
here=$(cd "$(dirname "$0")" && pwd)
jobs=${BSW_JOBS:-2}

# Proofs as sby file, task and an optional limit in seconds that replaces the default. The
# cluster and whole-slice tasks take longest, so they start first.
proofs=(
  "top.sby ci 600"
  "top_match.sby match 600"
  "l2_sa.sby match 400"
  "l2_sa.sby lemmas 400"
  "l2_sa.sby row 400"
  # The induction step of the whole slice took 939 s on eight cores and 1,177 s on two, and
  # machines differ in speed by up to two times.
  "slice_once.sby count 3600"
  "slice_once.sby contracts 400"
  "l1.sby answer 600"
  "l1_array.sby match"
  "l1_seq.sby place"
  "l1_seq.sby place_narrow"
  "l2_cam.sby match"
  "pwc.sby node"
  "pwc.sby gnode"
  "pwc.sby leaf"
  "l1.sby fence"
  "l1.sby stale"
  "l1.sby once"
  # Each took 113 s and 145 s on two cores
  "l1.sby fill 600"
  "l1.sby install 600"
  "l1.sby bound"
  "shoot.sby fence"
  "shoot.sby reach"
  "shoot.sby harts"
  "shoot.sby msg"
  "shoot.sby harts_reach"
  # The network proofs run with 8-bit fence numbers, because their induction steps did not
  # finish at 25 bits. The two wide tasks check them at 25 bits to a depth of 5.
  "net.sby once"
  "net.sby aged"
  "net.sby exact"
  "net.sby bound"
  "net.sby wide"
  "net.sby bound_wide"
  "slice_once.sby l2"
  "slice_once.sby mshr"
  "slice_once.sby walk"
  "slice_once.sby mem"
  "slice_fence.sby seq"
  "slice_fence.sby far"
  "slice_fence.sby walk"
  "slice_fence.sby pwc"
  "slice_fence.sby l2"
  "slice_fence.sby l2fence 400"
  "slice_fence.sby mshr"
)

mkdir -p "$work"
rm -f "$work/summary.txt"

# Run one proof and report its status
run_one() {
  local file=$1 task=$2 task_limit=${3:-$limit}
  local dir="$work/${file%.sby}_$task"
  local start=$SECONDS
  (cd "$here" && timeout "$task_limit" sby -f "$file" "$task" -d "$dir") > "$dir.log" 2>&1
  local rc=$?
  local status
  status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
  if [ "$rc" -eq 124 ]; then
    status="TIMEOUT"
  fi
  echo "formal: ${file%.sby} $task ${status:-ERROR} in $((SECONDS - start)) s" | tee -a "$work/summary.txt"
  [ "$status" = "PASS" ]
}

export -f run_one
export work limit here

echo "formal: ${#proofs[@]} proofs, $jobs at a time, $limit s limit each unless the proof sets its own"
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2"'
rc=$?
if [ "$rc" -ne 0 ] || [ "$(grep -c ' PASS ' "$work/summary.txt")" -ne "${#proofs[@]}" ]; then
  echo "formal: FAILED (logs in $work)" >&2
  exit 1
fi
echo "formal: all ${#proofs[@]} proofs passed"
