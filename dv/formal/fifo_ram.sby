[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions -G WIDTH=4 -G DEPTH=3 --top kh_fifo_ram kh_ram_1r1w.sv kh_fifo_ram.sv
depth3: read_slang -G WIDTH=4 -G DEPTH=3 --top fifo_ram_harness fifo_ram_harness.sv
depth4: read_slang --ignore-assertions -G WIDTH=4 -G DEPTH=4 --top kh_fifo_ram kh_ram_1r1w.sv kh_fifo_ram.sv
depth4: read_slang -G WIDTH=4 -G DEPTH=4 --top fifo_ram_harness fifo_ram_harness.sv
prep -top fifo_ram_harness

[files]
fifo_ram_harness.sv
../../rtl/common/kh_ram_1r1w.sv
../../rtl/common/kh_fifo_ram.sv
