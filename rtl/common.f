common/kh_ram_1r1w.sv
common/kh_ram_1rw.sv
common/kh_secded_enc.sv
common/kh_secded_dec.sv
common/kh_ram_ecc_1r1w.sv
common/kh_fifo.sv
common/kh_fifo_ram.sv
common/kh_rr_arb.sv
common/kh_prio_enc2.sv
common/kh_first_set.sv
common/kh_crc32_512.sv
common/kh_deadline_sweep.sv
common/kh_rst_stage.sv
