tx/kh_tx_pkg.sv
tx/kh_tx_db.sv
tx/kh_tx_plan.sv
tx/kh_tx_job.sv
tx/kh_tx_count.sv
tx/kh_tx_ent.sv
tx/kh_tx_sched.sv
tx/kh_tx_dead.sv
tx/kh_tx_msg.sv
tx/kh_tx_rotate.sv
tx/kh_tx_out.sv
tx/kh_tx_resend.sv
tx/kh_tx_launch.sv
tx/kh_tx_src.sv
tx/kh_tx.sv
