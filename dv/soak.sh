#!/usr/bin/env bash
# One test under a range of seeds: soak.sh BINARY TEST FIRST COUNT JOBS TIMEOUT OUT [PLUSARG...]
set -uo pipefail

if [[ $# -lt 7 ]]; then
  echo "usage: $0 BINARY TEST FIRST_SEED COUNT JOBS TIMEOUT OUT_DIR [PLUSARG...]" >&2
  exit 2
fi

binary=$(realpath "$1")
test=$2
first=$3
count=$4
jobs=$5
limit=$6
out=$7
shift 7
plusargs=("$@")

if [[ ! -x $binary ]]; then
  echo "soak: no simulator at $binary" >&2
  exit 2
fi

mkdir -p "$out"
rm -f "$out"/results.txt

# One run in a folder of its own. The test seed also sets the simulator seed,
# so that every run starts from an initial state of its own.
run_seed() {
  local seed=$1 log=$2 rc=0
  (cd "$(dirname "$log")" && timeout --kill-after=30 "$limit" "$binary" +test="$test" +seed="$seed" \
    "${plusargs[@]}" +verilator+rand+reset+2 +verilator+seed+"$seed" > "$(basename "$log")" 2>&1) || rc=$?
  rm -f "$(dirname "$log")"/coverage.dat
  echo "$rc"
}

# Verdict of one log: PASS needs exit code 0 and the test's own PASS line
verdict() {
  local rc=$1 log=$2
  if [[ $rc -eq 0 ]] && grep -q "^PASS $test:" "$log"; then
    echo PASS
  elif [[ $rc -eq 124 || $rc -eq 137 ]]; then
    echo TIMEOUT
  else
    echo FAIL
  fi
}

first_error() {
  grep -m1 -E '^ERROR|%Error|%Fatal|^FAIL|Assertion failed' "$1" || echo "no error line, last line: $(tail -1 "$1")"
}

# A failing seed runs once more, to tell whether it repeats
soak_one() {
  local seed=$1 dir=$out/s$1 rc status again=""
  mkdir -p "$dir"
  rc=$(run_seed "$seed" "$dir/run.log")
  status=$(verdict "$rc" "$dir/run.log")
  if [[ $status != PASS ]]; then
    local rerun_rc rerun_status
    rerun_rc=$(run_seed "$seed" "$dir/rerun.log")
    rerun_status=$(verdict "$rerun_rc" "$dir/rerun.log")
    if [[ $rerun_status == PASS ]]; then
      again="rerun passed"
    elif [[ $(first_error "$dir/run.log") == "$(first_error "$dir/rerun.log")" ]]; then
      again="rerun repeats it"
    else
      again="rerun failed differently: $(first_error "$dir/rerun.log")"
    fi
  fi
  local cycle error=""
  cycle=$(sed -n -E "s/^PASS $test: cycle ([0-9]+).*/\\1/p" "$dir/run.log" | head -1)
  [[ $status == PASS ]] || error=$(first_error "$dir/run.log")
  printf '%s\n' "$status" "$rc" "$cycle" "$error" "$again" > "$dir/result"
}

# Pool of runs
last=$((first + count - 1))
running=0
for seed in $(seq "$first" "$last"); do
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
  soak_one "$seed" &
  running=$((running + 1))
done
wait

# Summary in seed order
passed=0
failed=0
cycles=0
for seed in $(seq "$first" "$last"); do
  result=$out/s$seed/result
  if [[ ! -f $result ]]; then
    echo "seed $seed: NO-RESULT" >> "$out"/results.txt
    failed=$((failed + 1))
    continue
  fi
  mapfile -t fields < "$result"
  if [[ ${fields[0]} == PASS && -n ${fields[2]:-} ]]; then
    passed=$((passed + 1))
    cycles=$((cycles + fields[2]))
    echo "seed $seed: PASS cycle ${fields[2]}" >> "$out"/results.txt
  else
    failed=$((failed + 1))
    echo "seed $seed: ${fields[0]} exit ${fields[1]}: ${fields[3]:-} (${fields[4]:-})" >> "$out"/results.txt
  fi
done

grep -v -E '^seed [0-9]+: PASS' "$out"/results.txt || true
echo "soak $test ${plusargs[*]}: seeds $first to $last, $count runs, $passed passed, $failed failed," \
  "$cycles cycles in the runs that passed" | tee "$out"/summary.txt
[[ $failed -eq 0 ]]
