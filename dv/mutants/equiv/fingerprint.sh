#!/usr/bin/env bash
# Hash of what an equivalence proof of one row reads: fingerprint.sh ID
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
cd "$root"
export LC_ALL=C

id=${1:?usage: fingerprint.sh ID}
row=$(awk -F '\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
if [[ -z $row ]]; then
  echo "fingerprint.sh: no row $id" >&2
  exit 1
fi

{
  echo "$row"
  find rtl "dv/mutants/equiv" -type f \( -path 'rtl/*' -o -name "$id*" -o -name fingerprint.sh \) |
    sort | xargs sha256sum
} | sha256sum | cut -d ' ' -f 1
