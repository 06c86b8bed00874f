[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions -G WIDTH=4 -G DEPTH=3 --top kh_fifo kh_fifo.sv
depth3: read_slang -G WIDTH=4 -G DEPTH=3 --top fifo_harness fifo_harness.sv
depth4: read_slang --ignore-assertions -G WIDTH=4 -G DEPTH=4 --top kh_fifo kh_fifo.sv
depth4: read_slang -G WIDTH=4 -G DEPTH=4 --top fifo_harness fifo_harness.sv
prep -top fifo_harness

[files]
fifo_harness.sv
../../rtl/common/kh_fifo.sv
