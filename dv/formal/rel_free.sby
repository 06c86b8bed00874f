[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions -G NUM_TRACK=5 --top kh_rel_free kh_pkg.sv kh_ram_1r1w.sv kh_secded_enc.sv kh_secded_dec.sv kh_fifo_ram.sv kh_rel_free.sv
read_slang -G NUM_TRACK=5 --top rel_free_harness kh_pkg.sv rel_free_harness.sv
prep -top rel_free_harness

[files]
rel_free_harness.sv
../../rtl/pkg/kh_pkg.sv
../../rtl/common/kh_ram_1r1w.sv
../../rtl/common/kh_secded_enc.sv
../../rtl/common/kh_secded_dec.sv
../../rtl/common/kh_fifo_ram.sv
../../rtl/rel/kh_rel_free.sv
