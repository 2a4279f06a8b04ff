#!/usr/bin/env bash
# Record a finished proof in dv/mutants/proved.tsv: record.sh ID FINGERPRINT
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
table=$here/../proved.tsv
id=${1:?usage: record.sh ID FINGERPRINT}
fingerprint=${2:?usage: record.sh ID FINGERPRINT}

header='# Planted faults proved equal, written by the proof scripts in equiv/ (make mutant-proof-ID): "id<TAB>fingerprint"'
{
  echo "$header"
  grep -v -e '^#' -e "^$id"$'\t' "$table" 2> /dev/null || true
  printf '%s\t%s\n' "$id" "$fingerprint"
} | sort -k1,1 -s > "$table.tmp"
mv "$table.tmp" "$table"
