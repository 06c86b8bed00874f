[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions -G WIDTH=4 -G DEPTH=3 -G ECC=1 --top kh_fifo_ram fifo_ram_ecc_fault_ram.sv kh_secded_enc.sv kh_secded_dec.sv kh_fifo_ram.sv
depth3: read_slang -G WIDTH=4 -G DEPTH=3 --top fifo_ram_ecc_harness fifo_ram_ecc_harness.sv
depth4: read_slang --ignore-assertions -G WIDTH=4 -G DEPTH=4 -G ECC=1 --top kh_fifo_ram fifo_ram_ecc_fault_ram.sv kh_secded_enc.sv kh_secded_dec.sv kh_fifo_ram.sv
depth4: read_slang -G WIDTH=4 -G DEPTH=4 --top fifo_ram_ecc_harness fifo_ram_ecc_harness.sv
prep -top fifo_ram_ecc_harness

[files]
fifo_ram_ecc_harness.sv
fifo_ram_ecc_fault_ram.sv
../../rtl/common/kh_secded_enc.sv
../../rtl/common/kh_secded_dec.sv
../../rtl/common/kh_fifo_ram.sv
