rx/kh_rx_pkg.sv
rx/kh_rx_intake.sv
rx/kh_rx_ctx.sv
rx/kh_rx_wr.sv
rx/kh_rx_rtab.sv
rx/kh_rx_vc1.sv
rx/kh_rx.sv
