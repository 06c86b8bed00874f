#!/usr/bin/env bash
# Per-VI flops of the large build, by unit: flop bits outside RAM arrays at 256 VIs less those at 128 VIs, doubled.
set -euo pipefail
cd "$(dirname "$0")/../.."

out_dir="build/syn/vi_flops"
mkdir -p "$out_dir"

# RAM wrappers stay behavioural and their arrays stay memories, so only flops are counted
for vis in 256 128; do
  TMPDIR=/tmp yosys -q -l "$out_dir/yosys_$vis.log" -p "
    read_slang --ignore-assertions -G NUM_VI=$vis -Irtl/pkg -F rtl/kh_nic_large.f --top kh_nic;
    hierarchy -top kh_nic;
    proc;
    flatten;
    opt_clean;
    memory -nomap;
    opt_clean;
    write_json $out_dir/kh_nic_$vis.json" >/dev/null
done

python3 - "$out_dir" <<'PY'
import json
import sys
from collections import Counter

out_dir = sys.argv[1]


def flop_bits(vis):
    design = json.load(open(f"{out_dir}/kh_nic_{vis}.json"))
    bits = Counter()
    for name, cell in design["modules"]["kh_nic"]["cells"].items():
        if "dff" in cell["type"] or "dlatch" in cell["type"]:
            unit = name.split(".")[0] if name.startswith("u_") else "top"
            bits[unit] += int(cell["parameters"]["WIDTH"], 2)
    return bits


large = flop_bits(256)
half = flop_bits(128)
print(f"{'unit':12} {'flops':>8} {'per-VI':>8}")
total = 0
for unit in sorted(large):
    per_vi = 2 * (large[unit] - half[unit])
    total += per_vi
    print(f"{unit:12} {large[unit]:8d} {per_vi:8d}")
print(f"{'total':12} {sum(large.values()):8d} {total:8d}")
PY
