#!/usr/bin/env bash
# Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net, no initial value.
# read_slang defines SYNTHESIS, so RAMs map to ASAP7 macros, read here through their behavioural models.
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab
export TMPDIR=/tmp
status=0
for build in large small; do
  log="build/elab/$build.log"
  echo "== yosys $build"
  if ! yosys -q -l "$log" -p "
      read_slang --ignore-assertions -Irtl/pkg -F rtl/common_sim_macros.f -F rtl/kh_nic_$build.f --top kh_nic;
      hierarchy -check -top kh_nic;
      proc;
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
      select -assert-none a:init;
      check -assert -noinit;
      stat -top kh_nic" >/dev/null; then
    echo "elab $build failed, see $log"
    grep -E "ERROR|Warning|found" "$log" | head -40 || true
    status=1
  else
    echo "elab $build clean"
  fi
done
exit $status
