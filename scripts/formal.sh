#!/usr/bin/env bash
# Run every SymbiYosys proof (each task of dv/formal/*.sby) and every eqy proof (dv/formal/*.eqy).
# Prints one line per proof and fails unless every proof ends PASS.
set -uo pipefail
cd "$(dirname "$0")/.."
out="$(pwd)/build/formal"
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-600}
export TMPDIR=/tmp

for tool in sby eqy yosys; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done
rm -rf "$out"
mkdir -p "$out/results"

# PROOF LIST
# A line is "sby FILE TASK" (TASK empty for a file without tasks) or "eqy FILE".
list="$out/proofs.txt"
: >"$list"
for file in dv/formal/*.sby; do
  [ -e "$file" ] || continue
  tasks=$(sby --dumptasks "$file") || { echo "formal: cannot read the tasks of $file"; exit 1; }
  if [ -z "$tasks" ]; then
    echo "sby $file" >>"$list"
  else
    for task in $tasks; do
      echo "sby $file $task" >>"$list"
    done
  fi
done
for file in dv/formal/*.eqy; do
  [ -e "$file" ] || continue
  echo "eqy $file" >>"$list"
done
[ -s "$list" ] || { echo "formal: no proof under dv/formal"; exit 1; }

# ONE PROOF
# sby reports PASS for a model with no assertion and eqy for a design with no partition, so
# both are failures here.
run_proof() {
  local kind=$1 file=$2 task=${3:-}
  local name start status seconds work
  name=$(basename "$file" ".$kind")${task:+_$task}
  work="$out/$name"
  start=$(date +%s)
  if [ "$kind" = sby ]; then
    # sby finds the files of its [files] section from the folder it runs in
    (cd "$(dirname "$file")" && timeout "$limit" sby -f -d "$work" "$(basename "$file")" $task) >"$out/$name.log" 2>&1
    status=$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$out/$name.log" | tail -1)
    if [ "$status" = PASS ] && ! grep -qE '^ +[0-9]+ +\$(check|assert)$' "$work/model/design.log"; then
      status=NO_ASSERTION
    fi
  else
    # An eqy file named <unit>_mutant<N>.eqy compares rtl/ with the copy that has mutant row N applied
    local mutant
    mutant=$(sed -n 's/.*_mutant\([0-9]*\)$/\1/p' <<<"$name")
    if [ -n "$mutant" ] && ! python3 scripts/mutants.py copy "$mutant" "$out/mutants/m$mutant" >"$out/$name.log" 2>&1; then
      status=ERROR
    else
      timeout "$limit" eqy -f -d "$work" "$file" >>"$out/$name.log" 2>&1
      status=$(grep -oE "DONE \([A-Z]+" "$out/$name.log" | tail -1 | cut -c7-)
      if [ "$status" = PASS ] && ! grep -q "Successfully proved equivalence of partition" "$out/$name.log"; then
        status=NO_PARTITION
      fi
    fi
  fi
  [ -n "$status" ] || status=ERROR
  seconds=$(($(date +%s) - start))
  if [ "$seconds" -ge "$limit" ] && [ "$status" != PASS ]; then
    status=TIMEOUT
  fi
  printf '%-12s %-28s %5s s  %s\n' "$status" "$name" "$seconds" "build/formal/$name.log" | tee "$out/results/$name"
}
export -f run_proof
export out limit

start=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_proof "$@"' _ <"$list"
total=$(wc -l <"$list")
passed=$(cat "$out"/results/* 2>/dev/null | grep -c '^PASS ')
echo "formal: $passed of $total proofs passed in $(($(date +%s) - start)) s"
[ "$passed" -eq "$total" ]
