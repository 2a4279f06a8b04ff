#!/usr/bin/env bash
# Run mutant rows against their tests, each in its own copy of the tree
set -euo pipefail

usage() {
  cat >&2 << 'EOF'
usage: run.sh [-T TABLE] [-W WAIVERS] [-o DIR] [-j JOBS] [-t SECONDS] [-k] [-r] [-b RESULTS]
              [-u "UNIT..."] [ID...]
  Runs the rows of TABLE (default dv/mutants/table.tsv) given by ID, or those
  of the listed units, or all rows. Each row and each unmutated test run in a
  copy of the tree under DIR (default build/mutants). -t bounds the build and
  the run of each, -k keeps the copies, -r only reports the last results.
  With -b the unmutated runs are the results of make test in RESULTS, and
  none is run here.
  run.sh --snapshot DIR copies the tree to DIR/source, and
  run.sh --job row ID runs one row from such a copy.
EOF
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
cd "$root"

# The copies build under the caller's locale, because the compiler cache
# hashes it and the tree's own builds ran under it. The jobs that this script
# starts for itself inherit the caller's locale from MUTANT_CALLER_LOCALE.
if [[ -z ${MUTANT_CALLER_LOCALE:-} ]]; then
  if [[ -n ${LC_ALL+set} ]]; then
    MUTANT_CALLER_LOCALE="LC_ALL=$LC_ALL"
  else
    MUTANT_CALLER_LOCALE="-u LC_ALL"
  fi
  export MUTANT_CALLER_LOCALE
fi
read -r -a caller_locale <<< "$MUTANT_CALLER_LOCALE"
export LC_ALL=C

# Make of a copy, with no flags or job server of a calling make. The copy
# builds exactly as the tree does, coverage included, so that the compiler
# cache of the tree serves every file the fault leaves unchanged, and the
# unmutated run of make test is the row's baseline.
copy_make=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "${caller_locale[@]}" make --no-print-directory
  COMPILER_CACHE_DIR="$root/build/ccache" COMPILER_CACHE_BASE="$root" -C)

# Build targets under build/ that the test rule depends on
build_targets() {
  local tree=$1 test=$2
  "${copy_make[@]}" "$tree" -pq "run-$test" 2> /dev/null |
    awk -v target="run-$test:" '$1 == target && !found {
      found = 1
      for (i = 2; i <= NF; i++) if ($i ~ /^build\//) print $i
    }' || true
}

# Build, then run, the test in a tree; prints build-failed, timeout, crash, failed or passed
build_and_test() {
  local dir=$1 test=$2 rc=0
  local tree=$dir/tree
  local targets
  targets=$(build_targets "$tree" "$test")
  if [[ -z $targets ]]; then
    echo "no rule run-$test with a build step" > "$dir/build.log"
    echo build-failed
    return
  fi

  # Some test rules leave the output folder to the simulator, which makes
  # only the last level of it, so the parents are made here.
  for target in $targets; do
    mkdir -p "$tree/$(dirname "$target")"
  done

  # shellcheck disable=SC2086
  timeout --kill-after=30 "$MUTANT_TIMEOUT" "${copy_make[@]}" "$tree" $targets \
    > "$dir/build.log" 2>&1 || rc=$?
  if [[ $rc -eq 124 || $rc -eq 137 ]]; then
    echo timeout
    return
  elif [[ $rc -ne 0 ]]; then
    echo build-failed
    return
  fi

  timeout --kill-after=30 "$MUTANT_TIMEOUT" "${copy_make[@]}" "$tree" "run-$test" \
    > "$dir/run.log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]]; then
    echo passed
  elif [[ $rc -eq 124 || $rc -eq 137 ]]; then
    echo timeout
  elif grep -q -E 'Segmentation fault|Bus error|Illegal instruction|Killed|Error 1(32|35|37|39)\b' \
    "$dir/run.log"; then
    echo crash
  else
    echo failed
  fi
}

copy_tree() {
  local from=$1 tree=$2
  rm -rf "$tree"
  mkdir -p "$tree"
  tar -C "$from" --exclude=./build --exclude=./.git -cf - . | tar -C "$tree" -xf -
}

# First line of a failed run that says why
evidence() {
  grep -m 1 -i -E 'fail|error|assert|watchdog|mismatch|timeout' "$1" 2> /dev/null | cut -c1-100 || true
}

# One job: "base TEST" runs the unmutated test, "row ID" one mutant
run_job() {
  local kind=$1 name=$2
  local dir=$MUTANT_OUT/$kind-$name
  local status
  rm -rf "$dir"
  mkdir -p "$dir"
  copy_tree "$MUTANT_SOURCE" "$dir/tree"

  if [[ $kind == base ]]; then
    status=$(build_and_test "$dir" "$name")
  else
    local row file line old new test current
    row=$(awk -F '\t' -v id="$name" '$1 == id' "$MUTANT_TABLE")
    IFS=$'\t' read -r _ _ file line _ _ old new test <<< "$row"

    # The old text must still be exactly on its line
    current=$(sed -n "${line}p" "$dir/tree/$file" 2> /dev/null | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
    if [[ ! -f $dir/tree/$file || $current != "$old" ]]; then
      echo "line gone: $file:$line holds '$current'" > "$dir/build.log"
      status=line-gone
    else
      LINE=$line NEW=$new perl -i -pe 'if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/ }' "$dir/tree/$file"
      (cd "$dir/tree" && diff -u "$MUTANT_SOURCE/$file" "$file" > "$dir/mutant.diff") || true
      current=$(sed -n "${line}p" "$dir/tree/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
      if [[ $current != "$new" ]]; then
        echo "run.sh: $name: the new text did not land on $file:$line" >&2
        exit 1
      fi
      status=$(build_and_test "$dir" "$test")
      case $status in
        build-failed) status=no-build ;;
        failed) status=killed ;;
        passed) status=survived ;;
      esac
    fi
  fi

  echo "$status" > "$dir/status"
  [[ $status == killed || $status == failed ]] && evidence "$dir/run.log" > "$dir/evidence"
  [[ $MUTANT_KEEP == 1 ]] || rm -rf "$dir/tree"
  printf '%-5s %-24s %s\n' "$kind" "$name" "$status"
}

if [[ ${1:-} == --job ]]; then
  run_job "$2" "$3"
  exit 0
fi
if [[ ${1:-} == --snapshot ]]; then
  rm -rf "$2"
  mkdir -p "$2"
  copy_tree "$root" "$(realpath "$2")/source"
  exit 0
fi

# Options
table=dv/mutants/table.tsv
waivers=dv/mutants/waived.txt
out=build/mutants
jobs=1
limit=1800
keep=0
report_only=0
base_results=
units=
units_given=0
while getopts "T:W:o:j:t:krb:u:h" option; do
  case $option in
    T) table=$OPTARG ;;
    W) waivers=$OPTARG ;;
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    t) limit=$OPTARG ;;
    k) keep=1 ;;
    r) report_only=1 ;;
    b) base_results=$OPTARG ;;
    u)
      units=$OPTARG
      units_given=1
      ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ $jobs =~ ^[1-9][0-9]*$ && $limit =~ ^[1-9][0-9]*$ ]] || usage

if [[ ! -f $table ]]; then
  echo "mutants: no table $table" >&2
  exit 1
fi
if [[ $units_given == 1 && -z ${units// /} ]]; then
  echo "mutants: no units given" >&2
  exit 1
fi

# Waivers: "id # reason", two at most
declare -A waived=()
if [[ -f $waivers ]]; then
  while IFS= read -r entry || [[ -n $entry ]]; do
    [[ $entry =~ ^[[:space:]]*(\#.*)?$ ]] && continue
    if [[ $entry =~ ^[[:space:]]*(m[0-9]+)[[:space:]]+#[[:space:]]*([^[:space:]].*)$ ]]; then
      waived[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    else
      echo "mutants: $waivers: expected 'id # reason': $entry" >&2
      exit 1
    fi
  done < "$waivers"
fi
if [[ ${#waived[@]} -gt 2 ]]; then
  echo "mutants: ${#waived[@]} waivers in $waivers, two are allowed" >&2
  exit 1
fi

# Rows
declare -A row_unit=() row_kind=() row_test=()
ids=()
declare -A wanted_id=() wanted_unit=()
for id in "$@"; do wanted_id[$id]=1; done
for unit in $units; do wanted_unit[$unit]=1; done
while IFS=$'\t' read -r id unit file line kind operator old new test; do
  [[ $id =~ ^m[0-9]+$ ]] || continue
  if [[ -z $test || -z $new ]]; then
    echo "mutants: $table: row $id has missing fields" >&2
    exit 1
  fi
  if [[ $# -gt 0 ]]; then
    [[ -n ${wanted_id[$id]:-} ]] || continue
  elif [[ $units_given == 1 ]]; then
    [[ -n ${wanted_unit[$unit]:-} ]] || continue
  fi
  ids+=("$id")
  row_unit[$id]=$unit
  row_kind[$id]=$kind
  row_test[$id]=$test
done < "$table"
for id in "$@"; do
  if [[ -z ${row_test[$id]:-} ]]; then
    echo "mutants: no row $id in $table" >&2
    exit 1
  fi
done
if [[ ${#ids[@]} -eq 0 ]]; then
  echo "mutants: no rows selected from $table" >&2
  exit 1
fi

# Jobs: the unmutated tests first, then the rows, all from one snapshot of the tree
mkdir -p "$out"
MUTANT_TABLE=$(realpath "$table")
MUTANT_OUT=$(realpath "$out")
MUTANT_SOURCE=$MUTANT_OUT/source
export MUTANT_TABLE MUTANT_OUT MUTANT_SOURCE MUTANT_TIMEOUT=$limit MUTANT_KEEP=$keep
declare -A tests=()
for id in "${ids[@]}"; do tests[${row_test[$id]}]=1; done
{
  if [[ -z $base_results ]]; then
    for test in "${!tests[@]}"; do echo "base $test"; done | sort
  fi
  for id in "${ids[@]}"; do echo "row $id"; done
} > "$out/jobs.txt"
if [[ $report_only == 0 ]]; then
  copy_tree "$root" "$MUTANT_SOURCE"
  xargs -P "$jobs" -L 1 bash "$here/run.sh" --job < "$out/jobs.txt" || true
fi

# A row with a script equiv/ID.sh is proved when proved.tsv records a proof
# of the same sources, as its fingerprint says
proof_holds() {
  local id=$1 recorded fingerprint
  recorded=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$here/proved.tsv" 2> /dev/null)
  [[ -n $recorded ]] || return 1
  fingerprint=$("$here/equiv/fingerprint.sh" "$id") || return 1
  [[ $recorded == "$fingerprint" ]]
}

# Summary
waived_count=0
proved_count=0
declare -A count=([killed]=0 [survived]=0 [no-build]=0 [line-gone]=0 [timeout]=0 [crash]=0 [no-baseline]=0 [no-result]=0)
bad=0
echo
printf '%-6s %-14s %-8s %-26s %-20s %s\n' id unit kind test status evidence
for id in "${ids[@]}"; do
  test=${row_test[$id]}
  status=$(cat "$out/row-$id/status" 2> /dev/null || echo no-result)
  if [[ -n $base_results ]]; then
    base=$(cat "$base_results/$test.rc" 2> /dev/null || echo no-result)
    case $base in
      0) base=passed ;;
      build) base=build-failed ;;
      [0-9]*) base="failed with exit $base" ;;
    esac
  else
    base=$(cat "$out/base-$test/status" 2> /dev/null || echo no-result)
  fi
  note=$(cat "$out/row-$id/evidence" 2> /dev/null || true)
  if [[ $status != line-gone && $status != no-build && $base != passed ]]; then
    status=no-baseline
    note="unmutated test: $base"
  fi
  [[ -n ${count[$status]:-} ]] || status=no-result
  count[$status]=$((count[$status] + 1))
  if [[ $status == survived && -n ${waived[$id]:-} ]]; then
    note="waived: ${waived[$id]}"
    waived_count=$((waived_count + 1))
  elif [[ $status == survived && -f $here/equiv/$id.sh ]] && proof_holds "$id"; then
    note="proved equal (make mutant-proof-$id)"
    proved_count=$((proved_count + 1))
  elif [[ $status != killed ]]; then
    [[ $status == survived && -f $here/equiv/$id.sh ]] &&
      note="no proof for these sources (make mutant-proof-$id)"
    bad=1
  fi
  printf '%-6s %-14s %-8s %-26s %-20s %s\n' "$id" "${row_unit[$id]}" "${row_kind[$id]}" "$test" "$status" "$note"
done
others=""
for status in line-gone timeout crash no-baseline no-result; do
  [[ ${count[$status]} -gt 0 ]] && others+=", ${count[$status]} $status"
done
[[ -z $others ]] || echo "mutants: also ${others#, }"
[[ ${count[survived]} -eq 0 ]] ||
  echo "mutants: of the survivors, $waived_count waived and $proved_count proved equal"
echo "mutants: ${count[killed]} killed, ${count[survived]} survived, ${count[no-build]} no-build"
exit $bad
