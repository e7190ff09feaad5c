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

# Every copy compiles the C++ of its unchanged modules again, so all of them
# share the compiler cache of the tree. Paths are hashed relative to the
# tree, which the copies below it have in common.
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

mkdir -p "$out"
ids=("$@")

# Longest first: a row that needs a whole suite, then the unit
# testbenches, then rows with one test
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ && NF {
      rank = ($4 ~ /_regress$/) ? 0 : ($4 ~ /^unit_/) ? 1 : 2
      print rank "\t" $1
    }' "$table" | sort -n -k1,1 -k2,2 | cut -f2)
fi

# A surviving row marked equivalent has its proof run in the same slot, so
# that the proofs overlap the remaining runs.
prove_one() {
  local id=$1 note
  note=$(awk -F'\t' -v id="$id" '$1 == id {print $7}' "$root/$table")
  case $note in
    equivalent:*)
      if "$root/scripts/mutants_prove.sh" "$id" > "$out/prove_$id.log" 2>&1; then
        echo PASS > "$out/prove_$id.status"
      else
        echo FAIL > "$out/prove_$id.status"
      fi ;;
  esac
}

run_row() {
  local id=$1 tree="$out/m$1" result
  rm -rf "$tree" "$out/prove_$id.status" "$out/cpu_$id"
  mkdir -p "$tree"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/scripts" "$root/Makefile" "$tree/"
  if ! test_name=$(python3 "$root/scripts/mutants_apply.py" apply "$root/$table" "$id" "$tree"); then
    prove_one "$id"
    echo -e "$id\tgone"
    return
  fi
  if ! make -C "$tree" BUILD=build mutant-build TEST="$test_name" > "$tree/build.log" 2>&1; then
    prove_one "$id"
    echo -e "$id\tno-build\t$test_name"
    return
  fi
  timeout "$limit" make -C "$tree" BUILD=build mutant-run TEST="$test_name" > "$tree/run.log" 2>&1
  result=$?
  case $result in
    0)   prove_one "$id"
         echo -e "$id\tsurvived\t$test_name" ;;
    124) prove_one "$id"
         echo -e "$id\ttimeout\t$test_name" ;;
    *)   caught=$(grep -h -o -m1 '^FAIL [^ :]*' "$tree"/build/dim8/results/*.res \
                  "$tree"/build/vec/results/*.res "$tree"/build/tb/unit/*.res 2>/dev/null |
                  head -n 1 | cut -d' ' -f2)
         echo -e "$id\tkilled\t$test_name\t${caught:-$test_name}"
         rm -rf "$tree/build" ;;
  esac
}
# CPU time of each row, its build, run and proof, from the children that it
# waited for
run_one() {
  run_row "$1"
  times > "$out/cpu_$1"
}
export -f run_one run_row prove_one
export out root table limit

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort -n | tee "$out/results.tsv"

# A survivor passes only when the table waives it with a reason or marks it
# equivalent and its proof passed in this run.
bad=0
while IFS=$'\t' read -r id state _; do
  [ "$state" = killed ] && continue
  note=$(awk -F'\t' -v id="$id" '$1 == id {print $7}' "$table")
  case $note in
    waived:*)
      echo "mutant $id: $state, $note" ;;
    equivalent:*)
      if [ "$(cat "$out/prove_$id.status" 2>/dev/null)" = PASS ]; then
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
cpu=$(for id in "${ids[@]}"; do tail -n 1 "$out/cpu_$id" 2>/dev/null; done | tr 'ms' '  ' |
      awk '{ total += 60 * $1 + $2 + 60 * $3 + $4 } END { printf "%.0f", total / 60 }')
echo "mutants: $killed of $total killed, $bad neither killed, proved equivalent nor waived," \
     "${cpu:-0} CPU minutes"
[ "$bad" -eq 0 ]
