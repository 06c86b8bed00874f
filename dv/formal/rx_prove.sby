[tasks]
answer

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS --ignore-assertions kh_pkg.sv kh_rx_pkg.sv kh_fifo.sv kh_ram_1r1w.sv kh_rx_wr.sv --top kh_rx_wr
read_slang kh_pkg.sv kh_rx_pkg.sv rx_prove.sv --top rx_prove
hierarchy -top rx_prove
proc
flatten
connect -nomap -set probe_alloc_entry u_dut.alloc_entry
connect -nomap -set probe_done_entry u_dut.done_entry
check -assert
prep -top rx_prove

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/rx/kh_rx_pkg.sv
../../rtl/common/kh_fifo.sv
../../rtl/common/kh_ram_1r1w.sv
../../rtl/rx/kh_rx_wr.sv
rx_prove.sv
