net/kh_net.sv
