net/kh_net_vc1_ingress.sv
net/kh_net.sv
