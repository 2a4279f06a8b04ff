#!/usr/bin/env bash
# Equivalence of each unit of the top with its own gatesyn netlist, by eqcheck
set -euo pipefail

usage() {
  cat >&2 << 'EOF'
usage: unit_equiv.sh [-b BUILD] [-o DIR] [-w SECONDS] [-m GB] [-t THREADS] [-j JOBS] [-S]
                     [-n NETLIST [-T TOP] [-p UNIT].. [-s DIR].. [-u UNIT=MODULE]..] [-r RESET]
                     [-O REV] [UNIT..]
  Synthesizes each unit that the top instantiates (default: all of them) on
  its own, with the parameters that the top gives it in BUILD (default
  large), and proves the netlist equal to the unit's RTL with eqcheck, as
  make pnr-equiv does for the whole design (mode replace, golden_x
  dont_care). The glue logic of the top is compared only by the unit glue.
  Without -n, the netlists are each unit's own, not those of make pnr. -w and -m are each proof's wall and memory budgets (default 1800 s,
  no memory budget). A load pipe is named load_pipe0, load_pipe1 and so on.
  The store queue's parts are run only when named: sq_data, sq_head,
  sq_cmpl, sq_count and sq_fwd, each with the store queue's parameters, and
  sq_rest, the store queue with those five as black boxes in both designs.
  The load queue's parts are lq_wait, lq_replay, lq_viol and lq_perf, and
  lq_rest is the load queue with those four as boxes.
  With -n, the candidates are the modules of NETLIST, a netlist that keeps
  the units' borders, and nothing is synthesized. A unit's module is the
  one of its instance in the netlist's top, or the one that -u names. -T
  names the netlist's top: sp_lsu (the default), or sp_store_queue for a
  layout of the store queue alone, whose units are then its parts (sq_fwd0,
  sq_fwd1 and so on for the forwarding select of each load pipe) and
  sq_rest, the store queue itself with its parts as boxes. -p UNIT
  (load_queue or store_queue) says that the netlist keeps the parts of that
  unit, inside its instance of the top, and the unit is then proved as its
  parts and UNIT's rest (lq_rest or sq_rest) instead of whole. The
  unit glue, which runs only when named or under -n, is the top with every
  unit as a black box in both designs. A unit named glue+UNIT+UNIT.. is the top with
  every unit but those named as a black box, for a layout that carried a
  signal through a port that its unit does not read. -s gives stages that eqcheck takes
  as hints: DIR/UNIT/in/stages, as a run without -n leaves them, or DIR
  itself, such as the stages of the layout's own synthesis. With -s given
  more than once, a job that ends undecided or refused with one set is run
  again with the next, and a job that every set leaves refused is run
  without hints. -r names the unit's reset input,
  which is held low for one cycle before the comparison, so that a pass
  holds from reset only, not from every power-up state. -S synthesizes
  each unit and keeps its stages, for -s of a later run, and proves nothing.
  -O REV compares RTL with RTL: the reference is the unit's RTL at git
  revision REV, and the candidate is the netlist of the working tree's RTL,
  so a pass says that the working tree's unit does what it did at REV.
  -j runs that many proofs at a time (default 1), each with -t threads.
Exit: 0 when every unit is proved, else 1 when one differs, else 3 when a
  step could not run for one, else 2 (one or more undecided).
EOF
  exit 3
}

build=large
out=build/unit_equiv
wall=1800
rss=
threads=3
netlist=
netlist_top=sp_lsu
stage_dirs=()
reset=
old_rev=
synth_only=0
parallel=1
nested=()
declare -A unit_netlist_module
while getopts "b:o:w:m:t:j:n:T:p:s:u:r:O:Sh" opt; do
  case $opt in
    b) build=$OPTARG ;;
    o) out=$OPTARG ;;
    w) wall=$OPTARG ;;
    m) rss=$OPTARG ;;
    t) threads=$OPTARG ;;
    j) parallel=$OPTARG ;;
    p) nested+=("$OPTARG") ;;
    n) netlist=$(realpath "$OPTARG") ;;
    T) netlist_top=$OPTARG ;;
    s) stage_dirs+=("$(realpath "$OPTARG")") ;;
    u) unit_netlist_module[${OPTARG%%=*}]=${OPTARG#*=} ;;
    r) reset=$OPTARG ;;
    O) old_rev=$OPTARG ;;
    S) synth_only=1 ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))

root=$(git rev-parse --show-toplevel)
cd "$root"
export LC_ALL=C TMPDIR=/tmp

for tool in gatesyn eqcheck; do
  command -v "$tool" > /dev/null || { echo "unit_equiv: $tool not found" >&2; exit 4; }
done
lib_dir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
[[ -d $lib_dir ]] || { echo "unit_equiv: no ASAP7 libraries under $lib_dir" >&2; exit 4; }

# Slow-corner cells first, since they set the time unit, then the macros
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
macros=$(sed -n 's|^macros/\(.*\)\.sv$|\1|p' rtl/macros.f)
for macro in $macros; do
  libs+=("$lib_dir/$macro.lib")
done
for lib in "${libs[@]}"; do
  [[ -f $lib ]] || { echo "unit_equiv: missing library $lib" >&2; exit 4; }
done

# Parameters of the build, as NAME=VALUE
declare -A build_params
build_line=$(make --no-print-directory -pn -f Makefile 2> /dev/null |
  sed -n "s/^PARAMS_$build := //p" | head -n 1 || true)
[[ -n $build_line ]] || { echo "unit_equiv: no build $build" >&2; exit 4; }
for param in $build_line; do
  param=${param#-G}
  build_params[${param%%=*}]=${param#*=}
done
top_default() {
  sed -n "s/^ *parameter int unsigned $1 *= *\([0-9]*\).*/\1/p" rtl/sp_lsu.sv | head -n 1
}
for name in LD_PIPES SNOOP_ENTRIES; do
  [[ -n ${build_params[$name]:-} ]] || build_params[$name]=$(top_default "$name")
done

# Units and the parameters that the top derives for them. The module's own
# declarations say which of the build's parameters it takes.
declare -A unit_module unit_extra unit_instance
units_all=(dispatch ordering mdp load_queue store_queue sta_pipe dtlb dcache miss_unit
  store_drain atomic prefetch)
for unit in "${units_all[@]}"; do
  unit_module[$unit]=sp_$unit
  unit_instance[$unit]=u_$unit
done
unit_extra[dtlb]="PORTS=$((build_params[LD_PIPES] + 1))"
drain_holds=$((build_params[SNOOP_ENTRIES] > 2 ? 2 : 1))
unit_extra[miss_unit]="HOLDS=$((drain_holds + 1))"
for ((pipe = 0; pipe < build_params[LD_PIPES]; pipe++)); do
  units_all+=("load_pipe$pipe")
  unit_module[load_pipe$pipe]=sp_load_pipe
  unit_extra[load_pipe$pipe]="PIPE_ID=$pipe"
  unit_instance[load_pipe$pipe]="\\g_load_pipe[$pipe].u_load_pipe"
done

# Parts of the store queue, which take its SQ_ENTRIES alone, and of the load
# queue, which take its LQ_ENTRIES and LD_PIPES
declare -A unit_boxes unit_parts
sq_parts=
for part in data head cmpl count fwd; do
  unit_module[sq_$part]=sp_store_queue_$part
  sq_parts+=" sp_store_queue_$part"
done
unit_module[sq_rest]=sp_store_queue
unit_boxes[sq_rest]=$sq_parts
unit_instance[sq_rest]=u_store_queue
unit_parts[store_queue]="sq_data sq_head sq_cmpl sq_count"
for part in data head cmpl count; do
  unit_instance[sq_$part]=u_$part
done
for ((pipe = 0; pipe < build_params[LD_PIPES]; pipe++)); do
  unit_parts[store_queue]+=" sq_fwd$pipe"
  unit_module[sq_fwd$pipe]=sp_store_queue_fwd
  unit_instance[sq_fwd$pipe]="\\g_fwd[$pipe].u_fwd"
done
unit_parts[store_queue]+=" sq_rest"
unit_module[lq_rest]=sp_load_queue
unit_instance[lq_rest]=u_load_queue
unit_parts[load_queue]=
for part in wait replay viol perf; do
  unit_module[lq_$part]=sp_load_queue_$part
  unit_instance[lq_$part]=u_$part
  unit_boxes[lq_rest]+=" sp_load_queue_$part"
  unit_parts[load_queue]+="lq_$part "
done
unit_parts[load_queue]+=lq_rest

# The top's own logic, with every unit as a box
unit_module[glue]=sp_lsu
unit_boxes[glue]=$(for unit in "${units_all[@]}"; do echo "${unit_module[$unit]}"; done |
  sort -u | paste -sd' ' -)

units=("$@")

# The top's own logic with the named units left as logic, as glue+UNIT+UNIT,
# for a layout whose optimization crossed the borders of those units
for unit in "${units[@]}"; do
  [[ $unit == glue+* ]] || continue
  IFS=+ read -r -a parts <<< "${unit#glue+}"
  open=" "
  for part in "${parts[@]}"; do
    [[ -n ${unit_module[$part]:-} ]] || { echo "unit_equiv: no unit $part" >&2; exit 4; }
    open+="${unit_module[$part]} "
  done
  unit_module[$unit]=sp_lsu
  unit_boxes[$unit]=$(for other in "${units_all[@]}"; do
    [[ $open == *" ${unit_module[$other]} "* ]] || echo "${unit_module[$other]}"
  done | sort -u | paste -sd' ' -)
done

case $netlist_top in
  sp_lsu) default_units=("${units_all[@]}" glue) ;;
  sp_store_queue) read -r -a default_units <<< "${unit_parts[store_queue]}" ;;
  *) echo "unit_equiv: no units for a netlist top $netlist_top" >&2; exit 4 ;;
esac

# A unit whose parts the netlist keeps is proved as its parts and its rest,
# and its parts lie in its instance
for unit in "${nested[@]}"; do
  [[ $netlist_top == sp_lsu && -n ${unit_parts[$unit]:-} ]] ||
    { echo "unit_equiv: no parts of $unit in a netlist top $netlist_top" >&2; exit 4; }
  kept=()
  for other in "${default_units[@]}"; do
    if [[ $other == "$unit" ]]; then
      read -r -a parts <<< "${unit_parts[$unit]}"
      kept+=("${parts[@]}")
    else
      kept+=("$other")
    fi
  done
  default_units=("${kept[@]}")
  for part in ${unit_parts[$unit]}; do
    [[ ${unit_module[$part]} == "${unit_module[$unit]}" ]] ||
      unit_instance[$part]="${unit_instance[$unit]}/${unit_instance[$part]}"
  done
done
if [[ ${#units[@]} -eq 0 && -n $netlist ]]; then
  units=("${default_units[@]}")
elif [[ ${#units[@]} -eq 0 ]]; then
  units=("${units_all[@]}")
fi
for unit in "${units[@]}"; do
  [[ -n ${unit_module[$unit]:-} ]] || { echo "unit_equiv: no unit $unit" >&2; exit 4; }
done
[[ -z $netlist || -f $netlist ]] || { echo "unit_equiv: no netlist $netlist" >&2; exit 4; }
for dir in "${stage_dirs[@]}"; do
  [[ -d $dir ]] || { echo "unit_equiv: no stages $dir" >&2; exit 4; }
done

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
box_args=()
for macro in $macros; do
  box_args+=(--blackbox "$macro")
done
quoted_libs=$(printf "'%s', " "${libs[@]}")
rtl_dir=$root/rtl
ref_rtl_dir=$rtl_dir
if [[ -n $old_rev ]]; then
  [[ -z $netlist ]] || { echo "unit_equiv: -O and -n exclude each other" >&2; exit 4; }
  old_tree=$(realpath -m "$out")/rtl_at_rev
  rm -rf "$old_tree"
  mkdir -p "$old_tree"
  git archive "$old_rev" rtl | tar -x -C "$old_tree" ||
    { echo "unit_equiv: no rtl/ at revision $old_rev" >&2; exit 4; }
  git rev-parse "$old_rev" > "$old_tree/revision"
  ref_rtl_dir=$old_tree/rtl
fi

verdict() {
  case $1 in
    0) echo proved ;;
    1) echo differs ;;
    2) echo undecided ;;
    *) echo "could not run (exit $1)" ;;
  esac
}

# Module of an instance of the netlist's top, or of a path of instances such
# as u_store_queue/u_data
netlist_module() {
  local module=$netlist_top step steps
  IFS=/ read -r -a steps <<< "$1"
  for step in "${steps[@]}"; do
    module=$(INSTANCE=$step TOP=$module awk '$1 == "module" { sub(/\(.*/, "", $2); current = $2 }
      current == ENVIRON["TOP"] && $2 == ENVIRON["INSTANCE"] && $3 ~ /^\(/ { print $1; exit }' "$netlist")
    [[ -n $module ]] || return 0
  done
  echo "$module"
}

# Instances of boxes in a reference, as INSTANCE=BOX
box_pairs() {
  awk 'FNR == 1 { pass++ }
    pass == 1 && $1 == "module" { sub(/\(.*/, "", $2); box[$2] = 1 }
    pass == 2 && ($1 in box) && $3 ~ /^\(/ { print $2 "=" $1 }' "$1.boxes" "$1" | paste -sd' ' -
}

# Module $1 of the netlist and the modules below it, written to OUT. The
# instances of $1 named in $2 become the boxes given there, and what lies
# below them is left out. Prints the count of cells and of boxed instances.
extract_netlist() {
  TOP=$1 BOXES=$2 awk '
    BEGIN {
      count = split(ENVIRON["BOXES"], pairs, " ")
      for (i = 1; i <= count; i++) {
        split(pairs[i], pair, "=")
        box[pair[1]] = pair[2]
      }
    }
    FNR == 1 { pass++ }
    $1 == "module" { name = $2; sub(/\(.*/, "", name); current = name; defined[name] = 1 }
    { instance = $3 ~ /^\(/ && $1 != "assign" && $1 != "module"; boxed = current == ENVIRON["TOP"] && ($2 in box) }
    pass == 1 && instance && !boxed { below[current, $1] = 1 }

    # Modules that the top reaches
    pass == 2 && FNR == 1 {
      keep[ENVIRON["TOP"]] = 1
      do {
        grown = 0
        for (edge in below) {
          split(edge, part, SUBSEP)
          if ((part[1] in keep) && (part[2] in defined) && !(part[2] in keep)) {
            keep[part[2]] = 1
            grown = 1
          }
        }
      } while (grown)
    }

    pass == 2 && (current in keep) {
      if (instance && boxed) {
        sub(/[^ ]+/, box[$2])
        boxes++
      } else if (instance && !($1 in defined)) {
        cells++
      }
      print > ENVIRON["OUT"]
    }
    $1 == "endmodule" { current = "" }
    END { print cells + 0, boxes + 0 }' "$netlist" "$netlist"
}

run_job() {
  (cd "$1" && /usr/bin/time -f '%M' -o peak_kb eqcheck --config job.yaml > run.log 2>&1) || rc=$?
}

mkdir -p "$out"
summary=$out/summary.txt
printf '%-12s %-14s %-60s %8s %9s %10s\n' unit module parameters cells seconds peak_MB \
  > "$summary"
# One job, which leaves its line of the summary and its exit code in its folder
prove() {
  unit=$1
  module=${unit_module[$unit]}
  work=$out/$unit
  rm -rf "$work"
  mkdir -p "$work/in"

  # Build parameters that the module declares, then the derived ones
  params=()
  for name in "${!build_params[@]}"; do
    if grep -Eq "^ *parameter int unsigned $name\b" "rtl/$module.sv"; then
      params+=("-G$name=${build_params[$name]}")
    fi
  done
  for extra in ${unit_extra[$unit]:-}; do
    params+=("-G$extra")
  done
  shown=$(printf '%s\n' "${params[@]#-G}" | sort | paste -sd, -)
  unit_box_args=("${box_args[@]}")
  for box in ${unit_boxes[$unit]:-}; do
    unit_box_args+=(--blackbox "$box")
  done
  # eqcheck reads no parameters on an instance
  [[ -z ${unit_boxes[$unit]:-} ]] || unit_box_args+=(--boxes-by-parameters)

  # Reference as written, netlist as in the layout's synthesis or taken from -n
  rc=0
  candidate=$module
  hints=()
  cells=
  (cd "$work" && gatesyn ref --top "$module" "${params[@]}" "${unit_box_args[@]}" \
    "${lib_args[@]}" -o in/ref.v --findings ref.findings \
    -F "$ref_rtl_dir/sp_lsu.f" -F "$ref_rtl_dir/macros.f") > "$work/ref.log" 2>&1 || rc=5
  if [[ $rc -eq 0 && -n $netlist ]]; then
    candidate=${unit_netlist_module[$unit]:-}
    if [[ -z $candidate && $module == "$netlist_top" ]]; then
      candidate=$netlist_top
    elif [[ -z $candidate && -n ${unit_instance[$unit]:-} ]]; then
      candidate=$(netlist_module "${unit_instance[$unit]}")
    fi
    pairs=
    [[ -z ${unit_boxes[$unit]:-} ]] || pairs=$(box_pairs "$work/in/ref.v")
    boxed=-1
    if [[ -n $candidate ]]; then
      read -r cells boxed < <(OUT=$work/in/net.v extract_netlist "$candidate" "$pairs") || true
    fi
    if [[ ! -s $work/in/net.v || $boxed -ne $(wc -w <<< "$pairs") ]]; then
      echo "unit_equiv: the netlist has no module for $unit with its boxes" >&2
      rc=5
    fi
    # Stages of the unit's own synthesis, from a run without -n, or -s itself
    hints=()
    for dir in "${stage_dirs[@]}"; do
      if [[ -d $dir/$unit/in/stages ]]; then
        hints+=("$dir/$unit/in/stages")
      elif [[ -f $dir/ladder.txt ]]; then
        hints+=("$dir")
      fi
    done
    [[ ${#hints[@]} -eq 0 ]] || cp -r "${hints[0]}" "$work/in/stages"
  elif [[ $rc -eq 0 ]]; then
    (cd "$work" && gatesyn --top "$module" "${params[@]}" "${lib_args[@]}" "${unit_box_args[@]}" \
      --sdc "$root/syn/constraints.sdc" --threads "$threads" --same-polarity \
      --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
      --stages in/stages -o in/net.v -F "$rtl_dir/sp_lsu.f" -F "$rtl_dir/macros.f") \
      > "$work/synth.log" 2>&1 || rc=5
    cells=$(sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells.*/\1/p' "$work/synth.log" | head -n 1)
  fi
  if [[ $synth_only -eq 1 && -z $netlist ]]; then
    [[ $rc -eq 0 ]] || rc=3
    echo "$rc" > "$work/exit"
    printf '%-12s %-14s %-60s %8s  %s\n' "$unit" "$module" "$shown" "${cells:--}" \
      "$([[ $rc -eq 0 ]] && echo synthesized || echo "could not run")" | tee "$work/line"
    return
  fi

  seconds=0
  peak=-
  if [[ $rc -eq 0 ]]; then
    boxes=
    [[ -f $work/in/ref.v.boxes ]] && boxes=", 'in/ref.v.boxes'"
    {
      echo "input_paths:"
      echo "  - ['in/ref.v'$boxes]"
      echo "  - ['in/net.v'$boxes]"
      echo "verilog_design1_top: '$module'"
      echo "verilog_design2_top: '${candidate#\\}'"
      echo "liberty_files: [${quoted_libs%, }]"
      echo "mode: replace"
      echo "golden_x: dont_care"
      echo "coarse_cells: true"
      # A part without registers has no clock
      ! grep -Eq '^ *input +logic +i_clk\b' "rtl/$module.sv" || echo "clock: ['i_clk']"
      [[ ! -d $work/in/stages ]] || echo "hints: ['in/stages']"
      [[ -z $reset ]] || printf '%s\n' "reset: {$reset: 0}" "reset_cycles: 1"
      echo "budget_wall_s: $wall"
      [[ -z $rss ]] || echo "budget_rss_gb: $rss"
      echo "threads: $threads"
      echo "report_json: report.json"
      echo "log_file: eqcheck.log"
      echo "trace_vcd: difference.vcd"
    } > "$work/job.yaml"
    start=$(date +%s)
    run_job "$work"
    # Stages of another synthesis may not fit the netlist, or may not lead the
    # search to an answer
    used=1
    while [[ -n $netlist && $used -lt ${#hints[@]} && $rc -ne 0 && $rc -ne 1 ]]; do
      mv "$work/run.log" "$work/run_hints$used.log"
      rm -rf "$work/in/stages"
      cp -r "${hints[$used]}" "$work/in/stages"
      used=$((used + 1))
      rc=0
      run_job "$work"
    done
    if [[ -n $netlist && ${#hints[@]} -gt 0 && ( $rc -eq 3 || $rc -eq 4 ) ]]; then
      mv "$work/run.log" "$work/run_hints$used.log"
      sed -i '/^hints:/d' "$work/job.yaml"
      rc=0
      run_job "$work"
    fi
    echo "${hints[*]:0:$used}" > "$work/hints_tried"
    seconds=$(($(date +%s) - start))
    peak_kb=$(tail -n 1 "$work/peak_kb" 2> /dev/null | grep -x '[0-9]*' || true)
    peak=$((${peak_kb:-0} / 1024))
    # eqcheck's own figure also counts the checker that runs beside it
    reported=$(sed -n 's/.*"peak_rss_mb":\([0-9]*\).*/\1/p' "$work/report.json" 2> /dev/null || true)
    [[ ${reported:-0} -le $peak ]] || peak=$reported
  fi

  echo "$rc" > "$work/exit"
  printf '%-12s %-14s %-60s %8s %9s %10s  %s\n' "$unit" "$candidate" "$shown" "${cells:--}" \
    "$seconds" "$peak" "$(verdict $rc)" | tee "$work/line"
}

for unit in "${units[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $parallel ]]; do
    wait -n || true
  done
  prove "$unit" &
done
wait

# A difference outranks a failed step, which outranks no answer
worst=0
for unit in "${units[@]}"; do
  rc=$(cat "$out/$unit/exit" 2> /dev/null || echo 3)
  cat "$out/$unit/line" 2> /dev/null || printf '%-12s could not run\n' "$unit"
  case $rc in
    0) ;;
    1) worst=1 ;;
    2) [[ $worst -ne 0 ]] || worst=2 ;;
    *) [[ $worst -eq 1 ]] || worst=3 ;;
  esac
done >> "$summary"
exit $worst
