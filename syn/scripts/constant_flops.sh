#!/usr/bin/env bash
# Lists the register bits of one build that Yosys ties to a constant.
set -euo pipefail
cd "$(dirname "$0")/../.."

build="${1:-large}"
out_dir="build/syn/$build"
log="$out_dir/constant_flops.log"
mkdir -p "$out_dir"

# Same reading as synthesis, then only the flop optimization, so every bit it
# removes is listed with its register name.
TMPDIR=/tmp yosys -q -l "$log" -p "
  read_slang --ignore-assertions -D SYNTHESIS -Irtl/pkg -F rtl/common_sim_macros.f -F rtl/kh_nic_$build.f --top kh_nic;
  hierarchy -top kh_nic;
  proc;
  flatten;
  opt_expr;
  opt_clean;
  opt_dff -nodffe -nosdff" >/dev/null

# One line per register with the number of constant bits
grep -E "Setting constant|D = Q|never-active" "$log" |
  sed -E 's/ at position [0-9]+//; s/^Setting constant [01]-bit on //; s/ \(\$[a-z]+\) from module kh_nic\.$//' |
  sort | uniq -c | sort -rn >"$out_dir/constant_flops.txt" || true

echo "constant register bits: $(awk '{ sum += $1 } END { print sum + 0 }' "$out_dir/constant_flops.txt")"
cat "$out_dir/constant_flops.txt"
