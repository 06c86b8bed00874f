pkg/kh_pkg.sv
-F common.f
-F host_if.f
-F err.f
-F pkt.f
-F fmt.f
-F net.f
-F rel.f
-F rx.f
-F mbx.f
-F cq.f
-F tx.f
-F axi_m.f
kh_nic.sv
