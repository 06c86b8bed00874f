pkt/kh_pkt_pkg.sv
pkt/kh_pkt_pdid.sv
pkt/kh_pkt_cmd.sv
pkt/kh_pkt_send.sv
pkt/kh_pkt_state.sv
pkt/kh_pkt_dead.sv
pkt/kh_pkt_engine.sv
pkt/kh_pkt.sv
