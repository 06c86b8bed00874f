pkt/kh_pkt.sv
