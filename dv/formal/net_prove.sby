[tasks]
tx_credit
rx_credit
vc1_free
vc1_slots

[options]
mode prove
depth 4

[engines]
tx_credit: smtbmc yices
rx_credit: smtbmc yices
vc1_free: abc pdr
vc1_slots: abc pdr

[script]
~vc1_slots: read_slang -U SYNTHESIS --ignore-assertions kh_pkg.sv kh_fifo.sv kh_ram_1r1w.sv kh_fifo_ram.sv kh_first_set.sv kh_net_vc1_ingress.sv kh_net.sv -G NUM_PATH=4 --top kh_net
vc1_slots: read_slang -U SYNTHESIS --ignore-assertions kh_pkg.sv kh_fifo.sv kh_ram_1r1w.sv kh_first_set.sv kh_net_vc1_ingress.sv -G DEPTH=4 --top kh_net_vc1_ingress
tx_credit: read_slang -DCHECK_TX_CREDIT -DSTREAM_RULES kh_pkg.sv net_prove.sv --top net_prove
rx_credit: read_slang -DCHECK_RX_CREDIT kh_pkg.sv net_prove.sv --top net_prove
vc1_free: read_slang -DCHECK_VC1_FREE -DSTREAM_RULES kh_pkg.sv net_prove.sv --top net_prove
vc1_slots: read_slang kh_pkg.sv net_prove.sv --top net_vc1_prove
~vc1_slots: hierarchy -top net_prove
vc1_slots: hierarchy -top net_vc1_prove
proc
flatten
memory_collect
memory_map t:$mem_v2 r:MEMID=*credit_r* %i
memory_map t:$mem_v2 r:MEMID=*busy_r* %i
memory_map t:$mem_v2 r:MEMID=*drop_r* %i
tx_credit: memory_map t:$mem_v2 r:MEMID=*g_stream*mem_r* %i
tx_credit: connect -nomap -set probe_st_valid u_dut.st_valid
tx_credit: connect -nomap -set probe_st_pop u_dut.st_pop
tx_credit: connect -nomap -set probe_st_entry u_dut.st_entry
tx_credit: connect -nomap -set probe_credit_0 u_dut.credit_r[0]
tx_credit: connect -nomap -set probe_credit_1 u_dut.credit_r[1]
tx_credit: connect -nomap -set probe_busy_0 u_dut.busy_r[0]
tx_credit: connect -nomap -set probe_busy_1 u_dut.busy_r[1]
tx_credit: connect -nomap -set probe_drop_0 u_dut.drop_r[0]
tx_credit: connect -nomap -set probe_drop_1 u_dut.drop_r[1]
tx_credit: connect -nomap -set probe_vc0_drop u_dut.vc0_drop
tx_credit: connect -nomap -set probe_vc1_drop u_dut.vc1_drop
tx_credit: connect -nomap -set probe_ans_mem_0 u_dut.g_stream[0].u_stream.mem_r[0]
tx_credit: connect -nomap -set probe_ans_mem_1 u_dut.g_stream[0].u_stream.mem_r[1]
tx_credit: connect -nomap -set probe_ans_count u_dut.g_stream[0].u_stream.count_r
tx_credit: connect -nomap -set probe_ans_rd_ptr u_dut.g_stream[0].u_stream.rd_ptr_r
tx_credit: connect -nomap -set probe_ans_full u_dut.g_stream[0].u_stream.full_r
tx_credit: connect -nomap -set probe_ans_wr_ptr u_dut.g_stream[0].u_stream.wr_ptr_r
tx_credit: connect -nomap -set probe_vc0_mem_0 u_dut.g_stream[1].u_stream.mem_r[0]
tx_credit: connect -nomap -set probe_vc0_mem_1 u_dut.g_stream[1].u_stream.mem_r[1]
tx_credit: connect -nomap -set probe_vc0_count u_dut.g_stream[1].u_stream.count_r
tx_credit: connect -nomap -set probe_vc0_rd_ptr u_dut.g_stream[1].u_stream.rd_ptr_r
tx_credit: connect -nomap -set probe_vc0_full u_dut.g_stream[1].u_stream.full_r
tx_credit: connect -nomap -set probe_vc0_wr_ptr u_dut.g_stream[1].u_stream.wr_ptr_r
tx_credit: connect -nomap -set probe_vc1_mem_0 u_dut.g_stream[2].u_stream.mem_r[0]
tx_credit: connect -nomap -set probe_vc1_mem_1 u_dut.g_stream[2].u_stream.mem_r[1]
tx_credit: connect -nomap -set probe_vc1_count u_dut.g_stream[2].u_stream.count_r
tx_credit: connect -nomap -set probe_vc1_rd_ptr u_dut.g_stream[2].u_stream.rd_ptr_r
tx_credit: connect -nomap -set probe_vc1_full u_dut.g_stream[2].u_stream.full_r
tx_credit: connect -nomap -set probe_vc1_wr_ptr u_dut.g_stream[2].u_stream.wr_ptr_r
rx_credit: memory_map t:$mem_v2 r:MEMID=*buf_count_r* %i
rx_credit: connect -nomap -set probe_vc0_push_ready u_dut.vc0_push_ready
rx_credit: connect -nomap -set probe_rx_valid_r u_dut.rx_valid_r
rx_credit: connect -nomap -set probe_rx_vc_r u_dut.rx_vc_r
rx_credit: connect -nomap -set probe_vc0_count u_dut.u_ingress.count_r
rx_credit: connect -nomap -set probe_vc0_ram_count u_dut.u_ingress.ram_count_r
rx_credit: connect -nomap -set probe_vc0_buf_count u_dut.u_ingress.buf_count_r
rx_credit: connect -nomap -set probe_vc0_inflight u_dut.u_ingress.inflight_r
rx_credit: connect -nomap -set probe_vc0_full u_dut.u_ingress.full_r
rx_credit: connect -nomap -set probe_vc1_count u_dut.u_vc1_ingress.count_r
rx_credit: connect -nomap -set probe_data_queue_count u_dut.u_vc1_ingress.g_class[0].u_queue.count_r
rx_credit: connect -nomap -set probe_answer_queue_count u_dut.u_vc1_ingress.g_class[1].u_queue.count_r
rx_credit: connect -nomap -set probe_data_queue_valid u_dut.u_vc1_ingress.g_class[0].u_queue.valid_r
rx_credit: connect -nomap -set probe_answer_queue_valid u_dut.u_vc1_ingress.g_class[1].u_queue.valid_r
rx_credit: connect -nomap -set probe_data_queue_full u_dut.u_vc1_ingress.g_class[0].u_queue.full_r
rx_credit: connect -nomap -set probe_answer_queue_full u_dut.u_vc1_ingress.g_class[1].u_queue.full_r
rx_credit: connect -nomap -set probe_data_buf_count u_dut.u_vc1_ingress.buf_count_r[0]
rx_credit: connect -nomap -set probe_answer_buf_count u_dut.u_vc1_ingress.buf_count_r[1]
rx_credit: connect -nomap -set probe_vc1_inflight u_dut.u_vc1_ingress.inflight_r
rx_credit: connect -nomap -set probe_vc1_owed u_dut.owed_r
vc1_free: connect -nomap -set probe_st_valid u_dut.st_valid
vc1_free: connect -nomap -set probe_st_entry u_dut.st_entry
vc1_free: connect -nomap -set probe_credit_vc1 u_dut.credit_r[1]
vc1_free: connect -nomap -set probe_busy_vc1 u_dut.busy_r[1]
vc1_free: connect -nomap -set probe_quiet u_dut.quiet_r
vc1_free: connect -nomap -set probe_pick_vc1 u_dut.pick_vc1
vc1_slots: memory_map t:$mem_v2 r:MEMID=*buf_count_r* %i
vc1_slots: memory_map t:$mem_v2 r:MEMID=*u_queue*mem_r* %i
vc1_slots: connect -nomap -set probe_free u_dut.free_r
vc1_slots: connect -nomap -set probe_free_any u_dut.free_any
vc1_slots: connect -nomap -set probe_free_slot u_dut.free_slot
vc1_slots: connect -nomap -set probe_ram_push u_dut.ram_push
vc1_slots: connect -nomap -set probe_ram_read u_dut.ram_read
vc1_slots: connect -nomap -set probe_read_slot u_dut.read_slot
vc1_slots: connect -nomap -set probe_count u_dut.count_r
vc1_slots: connect -nomap -set probe_inflight u_dut.inflight_r
vc1_slots: connect -nomap -set probe_buf_count_0 u_dut.buf_count_r[0]
vc1_slots: connect -nomap -set probe_buf_count_1 u_dut.buf_count_r[1]
vc1_slots: connect -nomap -set probe_queue_count_0 u_dut.g_class[0].u_queue.count_r
vc1_slots: connect -nomap -set probe_queue_count_1 u_dut.g_class[1].u_queue.count_r
vc1_slots: connect -nomap -set probe_queue_rd_ptr_0 u_dut.g_class[0].u_queue.rd_ptr_r
vc1_slots: connect -nomap -set probe_queue_rd_ptr_1 u_dut.g_class[1].u_queue.rd_ptr_r
vc1_slots: connect -nomap -set probe_queue_wr_ptr_0 u_dut.g_class[0].u_queue.wr_ptr_r
vc1_slots: connect -nomap -set probe_queue_wr_ptr_1 u_dut.g_class[1].u_queue.wr_ptr_r
vc1_slots: connect -nomap -set probe_queue_valid_0 u_dut.g_class[0].u_queue.valid_r
vc1_slots: connect -nomap -set probe_queue_valid_1 u_dut.g_class[1].u_queue.valid_r
vc1_slots: connect -nomap -set probe_queue_full_0 u_dut.g_class[0].u_queue.full_r
vc1_slots: connect -nomap -set probe_queue_full_1 u_dut.g_class[1].u_queue.full_r
vc1_slots: connect -nomap -set probe_data_slot_0 u_dut.g_class[0].u_queue.mem_r[0]
vc1_slots: connect -nomap -set probe_data_slot_1 u_dut.g_class[0].u_queue.mem_r[1]
vc1_slots: connect -nomap -set probe_data_slot_2 u_dut.g_class[0].u_queue.mem_r[2]
vc1_slots: connect -nomap -set probe_data_slot_3 u_dut.g_class[0].u_queue.mem_r[3]
vc1_slots: connect -nomap -set probe_answer_slot_0 u_dut.g_class[1].u_queue.mem_r[0]
vc1_slots: connect -nomap -set probe_answer_slot_1 u_dut.g_class[1].u_queue.mem_r[1]
vc1_slots: connect -nomap -set probe_answer_slot_2 u_dut.g_class[1].u_queue.mem_r[2]
vc1_slots: connect -nomap -set probe_answer_slot_3 u_dut.g_class[1].u_queue.mem_r[3]
check -assert
~vc1_slots: prep -top net_prove
vc1_slots: prep -top net_vc1_prove

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/common/kh_fifo.sv
../../rtl/common/kh_ram_1r1w.sv
../../rtl/common/kh_fifo_ram.sv
../../rtl/common/kh_first_set.sv
../../rtl/net/kh_net_vc1_ingress.sv
../../rtl/net/kh_net.sv
net_prove.sv
