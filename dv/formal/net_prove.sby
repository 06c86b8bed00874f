[tasks]
tx_credit
rx_credit
vc1_free

[options]
mode prove
depth 4

[engines]
tx_credit: smtbmc yices
rx_credit: smtbmc yices
vc1_free: abc pdr

[script]
read_slang -U SYNTHESIS --ignore-assertions kh_pkg.sv kh_fifo.sv kh_ram_1r1w.sv kh_fifo_ram.sv kh_net.sv -G NUM_PATH=4 --top kh_net
tx_credit: read_slang -DCHECK_TX_CREDIT -DSTREAM_RULES kh_pkg.sv net_prove.sv --top net_prove
rx_credit: read_slang -DCHECK_RX_CREDIT kh_pkg.sv net_prove.sv --top net_prove
vc1_free: read_slang -DCHECK_VC1_FREE -DSTREAM_RULES kh_pkg.sv net_prove.sv --top net_prove
hierarchy -top net_prove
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
rx_credit: connect -nomap -set probe_rx_push_ready u_dut.rx_push_ready
rx_credit: connect -nomap -set probe_rx_valid_r u_dut.rx_valid_r
rx_credit: connect -nomap -set probe_rx_vc_r u_dut.rx_vc_r
rx_credit: connect -nomap -set probe_count_0 u_dut.g_rx[0].u_ingress.count_r
rx_credit: connect -nomap -set probe_ram_count_0 u_dut.g_rx[0].u_ingress.ram_count_r
rx_credit: connect -nomap -set probe_buf_count_0 u_dut.g_rx[0].u_ingress.buf_count_r
rx_credit: connect -nomap -set probe_inflight_0 u_dut.g_rx[0].u_ingress.inflight_r
rx_credit: connect -nomap -set probe_full_0 u_dut.g_rx[0].u_ingress.full_r
rx_credit: connect -nomap -set probe_count_1 u_dut.g_rx[1].u_ingress.count_r
rx_credit: connect -nomap -set probe_ram_count_1 u_dut.g_rx[1].u_ingress.ram_count_r
rx_credit: connect -nomap -set probe_buf_count_1 u_dut.g_rx[1].u_ingress.buf_count_r
rx_credit: connect -nomap -set probe_inflight_1 u_dut.g_rx[1].u_ingress.inflight_r
rx_credit: connect -nomap -set probe_full_1 u_dut.g_rx[1].u_ingress.full_r
vc1_free: connect -nomap -set probe_st_valid u_dut.st_valid
vc1_free: connect -nomap -set probe_st_entry u_dut.st_entry
vc1_free: connect -nomap -set probe_credit_vc1 u_dut.credit_r[1]
vc1_free: connect -nomap -set probe_busy_vc1 u_dut.busy_r[1]
vc1_free: connect -nomap -set probe_quiet u_dut.quiet_r
vc1_free: connect -nomap -set probe_pick_vc1 u_dut.pick_vc1
check -assert
prep -top net_prove

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/common/kh_fifo.sv
../../rtl/common/kh_ram_1r1w.sv
../../rtl/common/kh_fifo_ram.sv
../../rtl/net/kh_net.sv
net_prove.sv
