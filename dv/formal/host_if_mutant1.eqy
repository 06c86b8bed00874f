[gold]
read_slang --ignore-assertions --best-effort-hierarchy -U SYNTHESIS -G NUM_VI=32 -G NUM_TRACK=128 -G NUM_PATH=4 -G NUM_DEDUP=512 --top kh_host_if rtl/pkg/kh_pkg.sv rtl/common/kh_ram_1r1w.sv rtl/common/kh_secded_enc.sv rtl/common/kh_secded_dec.sv rtl/common/kh_ram_ecc_1r1w.sv rtl/common/kh_fifo.sv rtl/common/kh_rr_arb.sv rtl/host_if/kh_host_burst.sv rtl/host_if/kh_host_regs.sv rtl/host_if/kh_host_if.sv
blackbox kh_host_regs* kh_host_burst* kh_fifo* kh_rr_arb*
prep -top kh_host_if

[gate]
read_slang --ignore-assertions --best-effort-hierarchy -U SYNTHESIS -G NUM_VI=32 -G NUM_TRACK=128 -G NUM_PATH=4 -G NUM_DEDUP=512 --top kh_host_if rtl/pkg/kh_pkg.sv rtl/common/kh_ram_1r1w.sv rtl/common/kh_secded_enc.sv rtl/common/kh_secded_dec.sv rtl/common/kh_ram_ecc_1r1w.sv rtl/common/kh_fifo.sv rtl/common/kh_rr_arb.sv rtl/host_if/kh_host_burst.sv rtl/host_if/kh_host_regs.sv build/formal/mutants/m1/rtl/host_if/kh_host_if.sv
blackbox kh_host_regs* kh_host_burst* kh_fifo* kh_rr_arb*
prep -top kh_host_if

[collect *]
group *

[strategy sat]
use sat
depth 5
