host_if/kh_host_burst.sv
host_if/kh_host_regs.sv
host_if/kh_host_if.sv
