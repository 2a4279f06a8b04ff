#!/usr/bin/env bash
# Moves the generated files of a testbench build that are nearly all initial
# blocks into start-up groups: split_initial.sh DIR PREFIX GROUPS
set -euo pipefail

# A file goes to the start-up code when nearly all its bytes are in initial
# blocks. Those are the test sequences and the models' processes, which the
# simulator runs as coroutines. At -O0 they cut a top-level build by about a
# sixth of its CPU time, and the test runs took the same time.
initial_only() {
  awk 'function done() { if (total && initial * 10 >= total * 9) print prev }
       FNR == 1 { done(); total = 0; initial = 0; inside = 0; prev = FILENAME }
       /^[A-Za-z].*\(.*\{ *$/ { inside = /___eval_initial__/ }
       { total += length($0) + 1; if (inside) initial += length($0) + 1 }
       END { done() }' "$@"
}

dir=$1
prefix=$2
groups=$3
cd "$dir"

mapfile -t fast_groups < <(ls "${prefix}"_vm_classes_[0-9]*.cpp 2> /dev/null | sort -V)
[[ ${#fast_groups[@]} -gt 0 ]] || exit 0
mapfile -t files < <(sed -n 's/^#include "\(.*\)"$/\1/p' "${fast_groups[@]}")
mapfile -t initial < <(initial_only "${files[@]}")
[[ ${#initial[@]} -gt 0 ]] || exit 0

# Fill groups in file order up to an even share of the bytes, so that a
# change to one file changes few groups
write_groups() {
  local name=$1 count=$2
  shift 2
  local total per group=0 size=0 file bytes
  total=$(cat "$@" | wc -c)
  per=$((total / count + 1))
  rm -f "${name}"_[0-9]*.cpp
  : > "${name}_0.cpp"
  for file in "$@"; do
    bytes=$(wc -c < "$file")
    if ((size > 0 && size + bytes > per && group < count - 1)); then
      group=$((group + 1))
      size=0
      : > "${name}_${group}.cpp"
    fi
    echo "#include \"$file\"" >> "${name}_${group}.cpp"
    size=$((size + bytes))
  done
}

mapfile -t rest < <(printf '%s\n' "${files[@]}" | grep -vxF -f <(printf '%s\n' "${initial[@]}"))
write_groups "${prefix}_vm_classes" "${#fast_groups[@]}" "${rest[@]}"
write_groups "${prefix}_vm_initial" "$groups" "${initial[@]}"

# The fast list keeps the names of the simulator's own groups, and the slow
# list gets the start-up groups
kept=$(ls "${prefix}"_vm_classes_[0-9]*.cpp | sort -V | sed 's/\.cpp$//')
added=$(ls "${prefix}"_vm_initial_[0-9]*.cpp | sort -V | sed 's/\.cpp$//')
awk -v kept="$kept" -v added="$added" '
  /^VM_CLASSES_FAST \+=/ { print; n = split(kept, k, "\n"); for (i = 1; i <= n; i++) print "  " k[i] " \\"; skip = 1; next }
  /^VM_CLASSES_SLOW \+=/ { print; n = split(added, a, "\n"); for (i = 1; i <= n; i++) print "  " a[i] " \\"; next }
  skip && /^ / { next }
  { skip = 0; print }' "${prefix}_classes.mk" > "${prefix}_classes.mk.new"
mv "${prefix}_classes.mk.new" "${prefix}_classes.mk"
echo "split_initial: ${#initial[@]} of ${#files[@]} fast files into ${groups} start-up groups"
