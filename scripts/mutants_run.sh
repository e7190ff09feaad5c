#!/usr/bin/env bash
# ============================================================================
# mutants_run.sh : run each mutant of the table against its test
# ============================================================================
# Usage: mutants_run.sh TABLE OUTDIR [ID...]
# A mutant is killed only when its test fails in simulation (a check or the
# cycle watchdog). A build failure or a wall-clock time-out is not a kill.
set -uo pipefail

table=${1:?table}
out=${2:?outdir}
shift 2
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
root=$(pwd)

mkdir -p "$out"
ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(grep -v '^#' "$table" | cut -f1)
fi

run_one() {
  local id=$1 tree="$out/m$1" result
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/scripts" "$root/Makefile" "$tree/"
  if ! test_name=$(python3 "$root/scripts/mutants_apply.py" apply "$root/$table" "$id" "$tree"); then
    echo -e "$id\tgone"
    return
  fi
  if ! make -C "$tree" BUILD=build mutant-build TEST="$test_name" > "$tree/build.log" 2>&1; then
    echo -e "$id\tno-build\t$test_name"
    return
  fi
  timeout "$limit" make -C "$tree" BUILD=build mutant-run TEST="$test_name" > "$tree/run.log" 2>&1
  result=$?
  case $result in
    0)   echo -e "$id\tsurvived\t$test_name" ;;
    124) echo -e "$id\ttimeout\t$test_name" ;;
    *)   caught=$(grep -h -o -m1 '^FAIL [^ :]*' "$tree"/build/dim8/results/*.res \
                  "$tree"/build/tb/unit/*.res 2>/dev/null | head -n 1 | cut -d' ' -f2)
         echo -e "$id\tkilled\t$test_name\t${caught:-$test_name}"
         rm -rf "$tree/build" ;;
  esac
}
export -f run_one
export out root table limit

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort -n | tee "$out/results.tsv"

# A survivor passes only when the table waives it with a reason or marks it
# equivalent and its proof passes now.
bad=0
while IFS=$'\t' read -r id state _; do
  [ "$state" = killed ] && continue
  note=$(awk -F'\t' -v id="$id" '$1 == id {print $7}' "$table")
  case $note in
    waived:*)
      echo "mutant $id: $state, $note" ;;
    equivalent:*)
      if "$root/scripts/mutants_prove.sh" "$id" > "$out/prove_$id.log" 2>&1; then
        echo "mutant $id: $state, proved equivalent"
      else
        echo "mutant $id: $state, equivalence proof failed (see $out/prove_$id.log)"
        bad=$((bad + 1))
      fi ;;
    *)
      echo "mutant $id: $state"
      bad=$((bad + 1)) ;;
  esac
done < "$out/results.tsv"

killed=$(grep -c $'\tkilled' "$out/results.tsv" || true)
total=$(wc -l < "$out/results.tsv")
echo "mutants: $killed of $total killed, $bad neither killed, proved equivalent nor waived"
[ "$bad" -eq 0 ]
