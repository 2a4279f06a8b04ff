#!/usr/bin/env bash
# Draw mutant lines of one unit and append them to the mutant table
set -euo pipefail

usage() {
  cat >&2 << 'EOF'
usage: draw.sh [-T TABLE] [-t TEST] [-s SEED] [-f "FILE..."] [-g REGEX] UNIT COUNT control|data
  Draws COUNT logic lines of UNIT of the given kind with shuf, gives each the
  first operator of operators.txt that changes it, and appends the rows to
  TABLE (default dv/mutants/table.tsv). TEST defaults to the unit's own first
  test, else a top-level random test on the smallest build. SEED defaults to
  UNIT-KIND-ID, the id of the first new row. -f draws only from the listed
  files of the unit, and -g only from lines whose text matches the extended
  regular expression REGEX.
EOF
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
cd "$root"
export LC_ALL=C

table=dv/mutants/table.tsv
test_name=
seed=
only_files=
only_text=
while getopts "T:t:s:f:g:h" option; do
  case $option in
    T) table=$OPTARG ;;
    t) test_name=$OPTARG ;;
    s) seed=$OPTARG ;;
    f) only_files=$OPTARG ;;
    g) only_text=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ $# -eq 3 ]] || usage
unit=$1
count=$2
kind=$3
[[ $count =~ ^[1-9][0-9]*$ ]] || usage
[[ $kind == control || $kind == data ]] || usage

removed=dv/mutants/removed.tsv
top_default=top_random_min_s1

# Files of each unit
case $unit in
  dispatch) patterns="rtl/sp_dispatch*.sv" ;;
  address_pipes) patterns="rtl/sp_load_pipe*.sv rtl/sp_sta_pipe*.sv rtl/sp_agen*.sv" ;;
  dtlb) patterns="rtl/sp_dtlb*.sv" ;;
  load_queue) patterns="rtl/sp_load_queue*.sv" ;;
  store_queue) patterns="rtl/sp_store_queue*.sv" ;;
  ordering) patterns="rtl/sp_ordering*.sv" ;;
  predictor) patterns="rtl/sp_mdp*.sv" ;;
  dcache) patterns="rtl/sp_dcache*.sv" ;;
  miss_unit) patterns="rtl/sp_miss_unit*.sv" ;;
  store_drain) patterns="rtl/sp_store_drain*.sv" ;;
  atomics) patterns="rtl/sp_atomic*.sv" ;;
  prefetch) patterns="rtl/sp_prefetch*.sv" ;;
  ram)
    # Shared code, kept out of the project table
    if [[ $(realpath -m "$table") == $(realpath -m dv/mutants/table.tsv) ]]; then
      echo "draw: ram is for trial tables only" >&2
      exit 1
    fi
    patterns="rtl/common/sp_ram_1rw.sv"
    ;;
  *)
    echo "draw: unknown unit $unit" >&2
    exit 2
    ;;
esac

files=()
for pattern in $patterns; do
  for file in $pattern; do
    [[ -f $file ]] && files+=("$file")
  done
done
if [[ ${#files[@]} -eq 0 ]]; then
  echo "draw: $unit has no RTL yet ($patterns)" >&2
  exit 1
fi

# Part of the unit
if [[ -n $only_files ]]; then
  unit_files=" ${files[*]} "
  files=()
  for file in $only_files; do
    if [[ $unit_files != *" $file "* ]]; then
      echo "draw: $file is not a file of $unit" >&2
      exit 1
    fi
    files+=("$file")
  done
fi

# Test that should catch the faults
if [[ -z $test_name ]]; then
  fragment=dv/unit/$unit/tests.mk
  if [[ -f $fragment ]]; then
    test_name=$(awk '/^TESTS[[:space:]]*[+]=/ && !found { found = 1; sub(/^TESTS[[:space:]]*[+]=[[:space:]]*/, ""); print $1 }' "$fragment")
    if [[ -z $test_name || $test_name == *'$'* ]]; then
      echo "draw: cannot read a test name from $fragment, give one with -t" >&2
      exit 1
    fi
  else
    test_name=$top_default
  fi
fi
prereqs=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -pq "run-$test_name" 2> /dev/null |
  awk -v target="run-$test_name:" '$1 == target && !found { found = 1; $1 = ""; print }' || true)
if ! grep -q -E '(^| )build/' <<< "$prereqs"; then
  echo "draw: make has no rule run-$test_name with a build step under build/" >&2
  exit 1
fi

# Table header
if [[ ! -f $table ]]; then
  mkdir -p "$(dirname "$table")"
  {
    echo "# Deliberate test bugs: each row is planted only in a copy of the RTL under build/, never in the design"
    printf 'id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n'
  } > "$table"
fi

# Ids run on past every row ever drawn, removed ones included
drawn=("$table")
[[ -f $removed ]] && drawn+=("$removed")
last_id=$(cat "${drawn[@]}" |
  sed -n 's/^m0*\([0-9][0-9]*\)\t.*/\1/p' | sort -n | tail -1)
next_id=$((${last_id:-0} + 1))
[[ -n $seed ]] || seed=$unit-$kind-$next_id

# Random source: a fixed byte stream made from the seed
work=build/mutants/draw
mkdir -p "$work"
source_file=$work/random-$(printf '%s' "$seed" | tr -c 'A-Za-z0-9_.-' '_').bin
perl -MDigest::SHA=sha256 -e 'print sha256("$ARGV[0]:$_") for 0 .. 8191' "$seed" > "$source_file"

# Candidates not drawn before, by file and old text
perl dv/mutants/candidates.pl dv/mutants/operators.txt "${files[@]}" > "$work/all.tsv"
cat "${drawn[@]}" |
  awk -F '\t' '/^m[0-9]/ { print $3 "\t" $7 }' > "$work/taken.tsv"
awk -F '\t' -v kind="$kind" -v text="$only_text" 'FILENAME == ARGV[1] { taken[$0] = 1; next }
  $3 == kind && !(($1 "\t" $5) in taken) && (text == "" || $5 ~ text)' \
  "$work/taken.tsv" "$work/all.tsv" > "$work/pool.tsv"

available=$(wc -l < "$work/pool.tsv")
if [[ $available -lt $count ]]; then
  echo "draw: $unit has $available $kind candidates, $count asked" >&2
  exit 1
fi

# Draw and append
shuf -n "$count" --random-source="$source_file" "$work/pool.tsv" |
  awk -F '\t' -v OFS='\t' -v unit="$unit" -v test="$test_name" -v id="$next_id" \
    '{ printf "m%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n", id++, unit, $1, $2, $3, $4, $5, $6, test }' |
  tee -a "$table"
echo "draw: $count $kind rows of $unit appended to $table (seed $seed, $available candidates)" >&2
