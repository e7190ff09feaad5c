#!/usr/bin/env bash
# ============================================================================
# mutants_prove.sh : prove one mutant equivalent to the design
# ============================================================================
# Usage: mutants_prove.sh ID
# Exits 0 only when the proof for row ID passes. A missing tool, a missing
# config or an undecided proof is a failure.
set -uo pipefail

id=${1:?usage: mutants_prove.sh ID}
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants.tsv
name=row$(printf '%02d' "$id")
work=${PROVE_DIR:-$root/build/mutants_eqy}/$id
limit=${PROVE_TIMEOUT:-1800}

for tool in yosys yosys-abc sby eqy python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "mutants_prove: $tool not found"
    exit 1
  fi
done

if [ -f "$root/dv/mutants_eqy/$name.sby" ]; then
  config=$name.sby
elif [ -f "$root/dv/mutants_eqy/$name.eqy" ]; then
  config=$name.eqy
else
  echo "mutants_prove: no proof for row $id"
  exit 1
fi

# Gold and gate trees
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl" "$work/gold/"
cp -r "$root/rtl" "$work/gate/"
if ! python3 "$root/scripts/mutants_apply.py" apply "$table" "$id" "$work/gate" > /dev/null; then
  echo "mutants_prove: row $id does not apply"
  exit 1
fi
cp "$root/dv/mutants_eqy/$config" "$work/"

# A miter holds both copies in one design, so there the mutated module is
# renamed in the gate tree.
location=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$table")
path=${location%%:*}
module=$(basename "$path" .sv)
if [ "${config##*.}" = sby ]; then
  sed -i "s/^module $module\b/module gate_$module/" "$work/gate/$path"
fi

# Proof
status=
cd "$work" || exit 1
case $config in
  *.sby)
    timeout "$limit" sby -f "$config" > prove.log 2>&1
    status=$(cat "$name/status" 2> /dev/null | awk '{print $1}')
    ;;
  *.eqy)
    timeout "$limit" eqy -f "$config" > prove.log 2>&1
    status=$(cd "$name" 2> /dev/null && ls PASS FAIL UNKNOWN ERROR TIMEOUT 2> /dev/null | head -n 1)
    ;;
esac

echo "row $id ($location): ${status:-ERROR}"
[ "${status:-}" = PASS ]
