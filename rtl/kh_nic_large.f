-F kh_nic.f
