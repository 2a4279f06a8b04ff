#!/usr/bin/env bash
# Sequential equivalence of one mutant row with the design, by gatesyn and eqcheck
set -euo pipefail

usage() {
  cat >&2 << 'EOF'
usage: mutant_equiv.sh [-r REV] [-o DIR] [-w SECONDS] [-u MODE] [-l LINE] [-c] ID TOP BUILD
  Copies rtl/ of git revision REV (default HEAD) twice under DIR (default
  build/mutant_equiv), plants row ID of dv/mutants/table.tsv in one copy, and
  proves module TOP of the mutant equal to TOP of the original after a reset,
  with the parameters of BUILD (large, small, min or max) that TOP takes.
  The original is read as written (gatesyn ref) and the mutant is synthesized
  to ASAP7 cells. -c also proves the original's own netlist, as a control of
  the flow. -w is the budget of each proof (default 1800 s). -u says how
  registers that no reset sets power up (eqcheck's unset_registers, default
  coupled: alike in the two copies, as they are one design but for the row).
  -l plants the row on LINE instead of the row's own line, for a revision
  where its old text has moved; the text must still match exactly.
Exit: 0 proved, 1 disproved (the trace is in the folder), 2 undecided,
  3 or more the check could not run.
EOF
  exit 3
}

rev=HEAD
out=build/mutant_equiv
budget=1800
unset_mode=coupled
moved_line=
control=0
while getopts "r:o:w:u:l:ch" opt; do
  case $opt in
    r) rev=$OPTARG ;;
    o) out=$OPTARG ;;
    w) budget=$OPTARG ;;
    u) unset_mode=$OPTARG ;;
    l) moved_line=$OPTARG ;;
    c) control=1 ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ $# -eq 3 ]] || usage
id=$1
top=$2
build=$3

root=$(git rev-parse --show-toplevel)
cd "$root"
export LC_ALL=C

for tool in gatesyn eqcheck perl; do
  command -v "$tool" > /dev/null || { echo "mutant_equiv: $tool not found" >&2; exit 4; }
done
lib_dir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
[[ -d $lib_dir ]] || { echo "mutant_equiv: no ASAP7 libraries under $lib_dir" >&2; exit 4; }

# Slow-corner cells first, since they set the time unit, then the macros
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
macros=$(git show "$rev:rtl/macros.f" | sed -n 's|^macros/\(.*\)\.sv$|\1|p')
for macro in $macros; do
  libs+=("$lib_dir/$macro.lib")
done
for lib in "${libs[@]}"; do
  [[ -f $lib ]] || { echo "mutant_equiv: missing library $lib" >&2; exit 4; }
done

# Row of the table
row=$(git show "$rev:dv/mutants/table.tsv" | awk -F '\t' -v id="$id" '$1 == id')
[[ -n $row ]] || { echo "mutant_equiv: no row $id at $rev" >&2; exit 4; }
IFS=$'\t' read -r _ _ file line _ _ old new _ <<< "$row"
if [[ -n $moved_line ]]; then
  echo "mutant_equiv: $id planted on line $moved_line, not $line"
  line=$moved_line
fi

# Two copies, the row planted in the second
work=$out/$id-$top-$build
rm -rf "$work"
mkdir -p "$work/original" "$work/mutant" "$work/in"
git archive "$rev" rtl | tar -x -C "$work/original"
git archive "$rev" rtl | tar -x -C "$work/mutant"
current=$(sed -n "${line}p" "$work/mutant/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
if [[ $current != "$old" ]]; then
  echo "mutant_equiv: $file:$line holds '$current', not the row's old text" >&2
  exit 4
fi
LINE=$line NEW=$new perl -i -pe 'if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/ }' \
  "$work/mutant/$file"
(cd "$work" && diff -u "original/$file" "mutant/$file" > mutant.diff) || true

# Build parameters that the compared module declares
params=()
for param in $(make --no-print-directory -pn -f Makefile 2> /dev/null |
  sed -n "s/^PARAMS_$build := //p" | head -n 1); do
  name=${param#-G}
  name=${name%%=*}
  if grep -Eq "parameter[^;]*\\b$name\\b" "$work/original/rtl/$top.sv"; then
    params+=("$param")
  fi
done
echo "mutant_equiv: $id on $top, $build build: ${params[*]}"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
box_args=()
for macro in $macros; do
  box_args+=(--blackbox "$macro")
done
synth_args=(--threads 2 --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*'
  --dont-use 'SDF*' --dont-use 'ICG*')

# Original as written, mutant (and for the control the original) as cells
(cd "$work/original/rtl" && gatesyn ref --top "$top" "${params[@]}" "${box_args[@]}" \
  -o ../../in/original_ref.v --findings ../../in/original_ref.findings \
  -F sp_lsu.f -F macros.f) > "$work/ref.log" 2>&1 ||
  { echo "mutant_equiv: gatesyn ref failed, see $work/ref.log" >&2; exit 5; }
(cd "$work/mutant/rtl" && gatesyn --top "$top" "${params[@]}" "${lib_args[@]}" "${synth_args[@]}" \
  --stages ../../in/mutant_stages -o ../../in/mutant_net.v -F sp_lsu.f -F macros.f) \
  > "$work/synth_mutant.log" 2>&1 ||
  { echo "mutant_equiv: synthesis of the mutant failed, see $work/synth_mutant.log" >&2; exit 5; }

quoted_libs=$(printf "'%s', " "${libs[@]}")
job() {
  local name=$1 netlist=$2 stages=$3
  cat > "$work/$name.yaml" << EOF
input_paths:
  - ['in/original_ref.v']
  - ['in/$netlist']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: reset
reset: {i_rst_n: 0}
reset_cycles: 1
unset_registers: $unset_mode
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/$stages']
report_json: '$name.json'
log_file: '$name.log'
trace_vcd: '$name.vcd'
budget_wall_s: $budget
threads: 2
EOF
}

verdict() {
  case $1 in
    0) echo proved ;;
    1) echo "disproved, trace in $work/$2.vcd" ;;
    2) echo undecided ;;
    *) echo "could not run (exit $1)" ;;
  esac
}

if [[ $control -eq 1 ]]; then
  (cd "$work/original/rtl" && gatesyn --top "$top" "${params[@]}" "${lib_args[@]}" \
    "${synth_args[@]}" --stages ../../in/original_stages -o ../../in/original_net.v \
    -F sp_lsu.f -F macros.f) > "$work/synth_original.log" 2>&1 ||
    { echo "mutant_equiv: synthesis of the original failed" >&2; exit 5; }
  job control original_net.v original_stages
  rc=0
  (cd "$work" && eqcheck --config control.yaml > control.out 2>&1) || rc=$?
  echo "mutant_equiv: control (original against its own netlist): $(verdict $rc control)"
  [[ $rc -eq 0 ]] || exit 5
fi

job mutant mutant_net.v mutant_stages
rc=0
(cd "$work" && eqcheck --config mutant.yaml > mutant.out 2>&1) || rc=$?
echo "mutant_equiv: $id on $top, $build build: $(verdict $rc mutant)"
exit $rc
