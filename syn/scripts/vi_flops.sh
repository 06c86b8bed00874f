#!/usr/bin/env bash
# Per-VI flops of the large build, by unit: flop bits outside RAM arrays at 256 VIs less those at 128 VIs, doubled.
set -euo pipefail
cd "$(dirname "$0")/../.."

out_dir="build/syn/vi_flops"
mkdir -p "$out_dir"

# Register arrays outside the RAM wrappers count as flops, RAM arrays and the macro models do not
for vis in 256 128; do
  TMPDIR=/tmp yosys -q -l "$out_dir/yosys_$vis.log" -p "
    read_slang --ignore-assertions -G NUM_VI=$vis -Irtl/pkg -F rtl/common_sim_macros.f -F rtl/kh_nic_large.f --top kh_nic;
    hierarchy -top kh_nic;
    proc;
    flatten;
    opt_clean;
    memory_collect;
    write_json $out_dir/kh_nic_$vis.json" >/dev/null
done

python3 - "$out_dir" <<'PY'
import json
import sys
from collections import Counter

out_dir = sys.argv[1]


def flop_bits(vis):
    """Flop bits by the folder of the source line that makes them, RAM wrappers and macro models left out."""
    design = json.load(open(f"{out_dir}/kh_nic_{vis}.json"))
    bits = Counter()
    for cell in design["modules"]["kh_nic"]["cells"].values():
        src = cell.get("attributes", {}).get("src", "")
        path = src.split(":")[0]
        if "asap7_macros" in path or path.endswith(("kh_ram_1r1w.sv", "kh_ram_1rw.sv")):
            continue
        unit = path.split("/")[1] if path.startswith("rtl/") and path.count("/") > 1 else "top"
        params = cell["parameters"]
        if "dff" in cell["type"] or "dlatch" in cell["type"]:
            bits[unit] += int(params["WIDTH"], 2)
        elif cell["type"] == "$mem_v2":
            bits[unit] += int(params["WIDTH"], 2) * int(params["SIZE"], 2)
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
