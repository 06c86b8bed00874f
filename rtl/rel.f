rel/kh_rel_pkg.sv
rel/kh_rel_free.sv
rel/kh_rel_wheel.sv
rel/kh_rel_rescue.sv
rel/kh_rel_park.sv
rel/kh_rel_issue.sv
rel/kh_rel_read.sv
rel/kh_rel_decide.sv
rel/kh_rel_write.sv
rel/kh_rel_count.sv
rel/kh_rel_store.sv
rel/kh_rel_poison.sv
rel/kh_rel_notes.sv
rel/kh_rel_stages.sv
rel/kh_rel_pipe.sv
rel/kh_rel.sv
