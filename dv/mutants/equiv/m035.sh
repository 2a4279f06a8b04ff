#!/usr/bin/env bash
# Equivalence proof of planted fault m035 on the min build
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
cd "$root"
export LC_ALL=C

out=build/equiv/m035
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
fingerprint=$("$here/fingerprint.sh" m035)

# Min build: 16 KiB in 2 ways of 64-byte lines, 4 fill buffers, 2 write-back
# entries, 2 snoop entries, so one drain hold and two holds in all
line_pipe_params="-G SETS=128 -G WAYS=2 -G HOLD_CYCLES=64 -G SNOOP_ENTRIES=2"
miss_unit_params="-G FILL_BUFFERS=4 -G WB_ENTRIES=2 -G LD_PIPES=1 -G SNOOP_ENTRIES=2 -G HOLDS=2"
answer_params="-G SETS=128 -G WAYS=2 -G HOLD_CYCLES=64 -G SNOOP_ENTRIES=2 -G HOLDS=2"

# Row, planted in the gate copy only
row=$(awk -F '\t' '$1 == "m035"' dv/mutants/table.tsv)
IFS=$'\t' read -r _ _ file line _ _ old new _ <<< "$row"
cp -r rtl "$out/gold/"
cp -r rtl "$out/gate/"
current=$(sed -n "${line}p" "$out/gate/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
if [[ $current != "$old" ]]; then
  echo "m035: $file:$line no longer holds the row's old text" >&2
  exit 1
fi
LINE=$line NEW=$new perl -i -pe 'if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/ }' "$out/gate/$file"

for side in gold gate; do
  perl "$here/m035_line_pipe.pl" "$side" "$out/$side/rtl/sp_dcache_line_pipe.sv"
  perl "$here/m035_miss_unit.pl" "$side" "$out/$side/rtl"
done

sources=$(grep -v -e '^//' -e 'sp_lsu.sv' rtl/sp_lsu.f)

# Two copies of one module, every register matched by name, proved by induction.
# The structural merge first shares the logic that the two copies have alike,
# so the induction only sees the cone of the fault.
equiv_script() {
  local top=$1 params=$2 blacklist=$3 options=$4
  for side in gold gate; do
    echo "read_slang -D SYNTHESIS --top $top $params $(sed "s|^|$out/$side/rtl/|" <<< "$sources" | tr '\n' ' ')"
    echo "proc; flatten; opt_clean; memory_map; opt -fast"
    echo "rename $top $side"
    echo "design -stash $side"
  done
  cat << YS
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist $blacklist gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_induct -seq 1 $options
equiv_status -assert
YS
}

# Wires that may differ while no snoop is queued, and are compared through
# their seen versions instead
printf '%s\n' o_snoop_ready o_bq_snoop_line snoop_set snoop_tag snoop_drain_held \
  u_select.i_snoop u_select.i_bq_snoop_match u_select.i_snoop_drain_held u_select.snoop_set \
  u_select.snoop_tag u_select.snoop_held u_select.snoop_base u_select.snoop_can \
  u_select.snoop_line_busy \
  u_select.o_snoop_ready u_hold.i_snoop_line u_hold.o_snoop_held > "$out/line_pipe.blacklist"
printf '%s\n' o_snoop u_snoop.o_snoop u_snoop.u_queue.o_snoop u_snoop.i_snoop_ready \
  u_snoop.u_queue.i_snoop_ready u_snoop.stage_line_r u_snoop.stage_line_nxt u_snoop.o_wb_lookup_line \
  wb_lookup_line \
  u_wb.i_snoop_line u_wb.snoop_match u_wb.o_snoop_hit u_wb.o_snoop_data wb_snoop_hit \
  wb_snoop_data u_snoop.i_wb_hit u_snoop.i_wb_data > "$out/miss_unit.blacklist"

equiv_script sp_dcache_line_pipe "$line_pipe_params" "$out/line_pipe.blacklist" "" > "$out/line_pipe.ys"
equiv_script sp_miss_unit "$miss_unit_params" "$out/miss_unit.blacklist" "-set-assumes" > "$out/miss_unit.ys"

# The miss unit's assumption: the line pipe answers a snoop four cycles after taking it
{
  printf '[options]\nmode prove\ndepth 8\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n'
  echo "read_slang -D SYNTHESIS --top m035_answer_formal $answer_params $(xargs -n 1 basename <<< "$sources" | tr '\n' ' ') m035_answer_formal.sv"
  printf 'prep -top m035_answer_formal\nmemory_map\nopt -fast\nsetundef -undriven -anyseq\n\n[files]\n'
  sed "s|^|$root/rtl/|" <<< "$sources"
  echo "$here/m035_answer_formal.sv"
} > "$out/answer.sby"

# The three parts run side by side
yosys -q -m slang -l "$out/line_pipe.log" "$out/line_pipe.ys" > /dev/null 2>&1 &
line_pipe_job=$!
yosys -q -m slang -l "$out/miss_unit.log" "$out/miss_unit.ys" > /dev/null 2>&1 &
miss_unit_job=$!
answer_status=0
sby -f -d "$out/answer" "$out/answer.sby" > "$out/answer.log" 2>&1 || answer_status=$?

status=0
for part in line_pipe miss_unit; do
  job=${part}_job
  if wait "${!job}"; then
    echo "m035: $part proved equal"
  else
    echo "m035: $part not proved, see $out/$part.log"
    status=1
  fi
done
if [[ $answer_status -eq 0 ]]; then
  echo "m035: answer timing proved"
else
  echo "m035: answer timing not proved, see $out/answer.log"
  status=1
fi

# The summary of the mutant run takes the row as proved only for the same
# sources, from the record in dv/mutants/proved.tsv
if [[ $status -eq 0 ]]; then
  echo "proved $fingerprint" > "$out/result"
  "$here/record.sh" m035 "$fingerprint"
else
  echo "failed $fingerprint" > "$out/result"
fi
exit $status
