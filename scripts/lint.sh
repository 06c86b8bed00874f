#!/usr/bin/env bash
# Verilator -Wall and slang on both builds of the whole design.
set -euo pipefail
cd "$(dirname "$0")/.."
status=0
for build in large small; do
  echo "== verilator $build"
  verilator --lint-only -Wall --top-module kh_nic -Irtl/pkg rtl/lint/verilator.vlt \
    -F "rtl/kh_nic_$build.f" || status=1
  echo "== slang $build"
  slang --top kh_nic -Irtl/pkg -F "rtl/kh_nic_$build.f" || status=1
done
exit $status
