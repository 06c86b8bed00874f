axi_m/kh_axi_m.sv
