fmt/kh_fmt_tx_ring.sv
fmt/kh_fmt_tx_ans.sv
fmt/kh_fmt_tx.sv
fmt/kh_fmt_rx_vc.sv
fmt/kh_fmt_rx.sv
fmt/kh_fmt.sv
