pkg/kh_pkg.sv
-F common.f
kh_nic.sv
