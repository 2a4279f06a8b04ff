#!/usr/bin/env bash
# Summary of make test: run_tests.sh RESULTS_DIR KNOWN_FAILURES TEST...
set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 RESULTS_DIR KNOWN_FAILURES [TEST...]" >&2
  exit 2
fi

results=$1
known_file=$2
shift 2

declare -A known_reason=()
declare -A seen=()
bad_list=0

# Known failures: "name # reason" per line
if [[ -f $known_file ]]; then
  line_number=0
  while IFS= read -r line || [[ -n $line ]]; do
    line_number=$((line_number + 1))
    [[ $line =~ ^[[:space:]]*$ ]] && continue
    if [[ $line =~ ^[[:space:]]*([A-Za-z0-9_.+-]+)[[:space:]]+#[[:space:]]*([^[:space:]].*)$ ]]; then
      known_reason[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    else
      echo "test: $known_file:$line_number: expected 'name # reason': $line"
      bad_list=1
    fi
  done < "$known_file"
fi

passed=0
failed=0
known_failed=()
known_passed=()
duplicates=()

for name in "$@"; do
  if [[ -n ${seen[$name]:-} ]]; then
    duplicates+=("$name")
    continue
  fi
  seen[$name]=1

  rc_file=$results/$name.rc
  log=$results/$name.log
  rc=""
  [[ -f $rc_file ]] && rc=$(< "$rc_file")

  # A failed build, a missing result, a time-out or a crash fails whether
  # listed or not
  if [[ $rc == build ]]; then
    status=BUILD-FAIL
  elif [[ ! $rc =~ ^[0-9]+$ ]]; then
    status=NO-RESULT
  elif [[ $rc -eq 0 ]]; then
    status=PASS
  elif [[ $rc -eq 124 || $rc -eq 137 ]]; then
    status=TIMEOUT
  elif grep -q -E 'Segmentation fault|Bus error|Illegal instruction|Killed|Error 1(32|35|37|39)\b' "$log" 2>/dev/null; then
    status=CRASH
  elif [[ -n ${known_reason[$name]:-} ]]; then
    status=KNOWN-FAIL
  else
    status=FAIL
  fi

  case $status in
    PASS)
      passed=$((passed + 1))
      [[ -n ${known_reason[$name]:-} ]] && known_passed+=("$name")
      ;;
    KNOWN-FAIL)
      known_failed+=("$name")
      ;;
    *)
      failed=$((failed + 1))
      ;;
  esac
  printf '%-10s %-32s %s\n' "$status" "$name" "$log"
done

# Stale or finished entries of the known-failure list
stale=()
for name in "${!known_reason[@]}"; do
  [[ -z ${seen[$name]:-} ]] && stale+=("$name")
done

if [[ ${#known_failed[@]} -gt 0 ]]; then
  echo "known failures that failed: ${known_failed[*]}"
fi
if [[ ${#known_passed[@]} -gt 0 ]]; then
  echo "listed as known failures but passed, take them off $known_file: ${known_passed[*]}"
fi
if [[ ${#stale[@]} -gt 0 ]]; then
  echo "listed in $known_file but not registered: ${stale[*]}"
fi
if [[ ${#duplicates[@]} -gt 0 ]]; then
  echo "registered more than once: ${duplicates[*]}"
fi

ran=$((passed + failed + ${#known_failed[@]}))
if [[ $ran -eq 0 ]]; then
  echo "test: no tests ran"
fi
echo "test: $passed passed, $failed failed"

if [[ $failed -gt 0 || $ran -eq 0 || $bad_list -ne 0 || ${#duplicates[@]} -gt 0 ]]; then
  exit 1
fi
