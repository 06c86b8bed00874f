err/kh_err.sv
