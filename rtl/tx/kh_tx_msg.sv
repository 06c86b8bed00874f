// Message and served-job table, completion events and the packet scheduler.
module kh_tx_msg
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_MSG = LARGE_NUM_MSG,
    parameter int NUM_SERVED = LARGE_NUM_SERVED,
    parameter int NUM_RCHUNK = LARGE_NUM_RCHUNK,
    localparam int NUM_ENT = NUM_MSG + NUM_SERVED
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  kh_teardown_t                         i_teardown,
    input  logic         [             VI_W-1:0] i_td_vi,
    output logic                                 o_td_busy,
    output logic                                 o_err_issue,
    output logic                                 o_err_drop,
    output kh_ecc_rpt_t                          o_ecc,
    input  logic         [           NUM_VI-1:0] i_enable,
    output logic         [$clog2(NUM_MSG+1)-1:0] o_free_count,

    input  logic           i_fetch_valid,
    output logic           o_fetch_ready,
    input  kh_tx_fetched_t i_fetch,

    input  logic           i_job_valid,
    output logic           o_job_ready,
    input  kh_served_job_t i_job,

    // Owner ASID of each served job, read from the context RAM
    output logic              o_look_valid,
    input  logic              i_look_ready,
    output logic [  VI_W-1:0] o_look_vi,
    input  logic              i_look_done,
    input  logic [ASID_W-1:0] i_look_asid,
    input  logic              i_look_bad,

    input  logic       i_resend_valid,
    output logic       o_resend_ready,
    input  kh_resend_t i_resend,

    output logic         o_final_valid,
    input  logic         i_final_ready,
    output kh_final_t    o_final,
    input  logic         i_msg_stop_valid,
    output logic         o_msg_stop_ready,
    input  kh_msg_ref_t  i_msg_stop,
    input  logic         i_msg_done_valid,
    output logic         o_msg_done_ready,
    input  kh_msg_done_t i_msg_done,

    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output kh_cq_rec_t o_rec,

    output logic                       o_plan_valid,
    input  logic                       i_plan_ready,
    output kh_tx_plan_t                o_plan,
    output logic         [NUM_ENT-1:0] o_stop,
    input  logic                       i_event_valid,
    input  kh_tx_event_t               i_event,

    output logic        o_log_valid,
    input  logic        i_log_ready,
    output kh_log_rec_t o_log,
    output logic        o_log_lost
);

  localparam int ENT_W = $clog2(NUM_ENT);
  localparam int MSG_W = $clog2(NUM_MSG);
  localparam int JOB_W = NUM_SERVED > 1 ? $clog2(NUM_SERVED) : 1;
  localparam int RC_W = $clog2(NUM_RCHUNK);
  localparam int PIPE_W = 6;  // packets of one entry inside the unit
  localparam logic [PIPE_W-1:0] PIPE_MAX = PIPE_W'(48);

  // ENTRY STATE
  logic [   NUM_ENT-1:0]                 alloc_r;
  logic [   NUM_ENT-1:0][           1:0] kind_r;
  logic [   NUM_ENT-1:0][          15:0] gen_r;
  logic [   NUM_ENT-1:0][      VI_W-1:0] vi_r;
  logic [   NUM_ENT-1:0][     NUM_W-1:0] total_r;
  logic [   NUM_ENT-1:0][     NUM_W-1:0] issued_r;
  logic [   NUM_ENT-1:0][     NUM_W-1:0] launched_r;
  logic [   NUM_ENT-1:0][    PIPE_W-1:0] new_pipe_r;
  logic [   NUM_ENT-1:0][    PIPE_W-1:0] resend_pipe_r;
  logic [   NUM_ENT-1:0]                 stop_r;  // stop from kh_rel
  logic [   NUM_ENT-1:0]                 fault_r;  // source fault
  logic [   NUM_ENT-1:0]                 fault_first_r;  // source fault before any stop
  logic [   NUM_ENT-1:0]                 final_sent_r;
  logic [   NUM_ENT-1:0]                 td_r;
  logic [   NUM_ENT-1:0]                 td_ecc_r;  // torn down after an uncorrectable error
  logic [   NUM_ENT-1:0]                 ecc_r;  // table word uncorrectable
  logic [   NUM_ENT-1:0]                 imm_r;  // completes without traffic
  logic [   NUM_ENT-1:0][           7:0] imm_status_r;

  // Chunks opened per read-table index, for READ_REQ resends
  logic [NUM_RCHUNK-1:0][     NUM_W-1:0] chunk_number_r;
  logic [NUM_RCHUNK-1:0][RTAG_GEN_W-1:0] chunk_gen_r;

  logic [   NUM_ENT-1:0]                 halted;
  logic [   NUM_ENT-1:0]                 work_req;
  logic [   NUM_ENT-1:0]                 final_need;
  logic [   NUM_ENT-1:0]                 td_free_need;
  logic [   NUM_ENT-1:0]                 imm_need;
  logic [   NUM_ENT-1:0]                 house_req;

  always_comb begin
    for (int e = 0; e < NUM_ENT; e++) begin
      halted[e] = stop_r[e] || fault_r[e] || td_r[e] || ecc_r[e];
      work_req[e] = alloc_r[e] && !imm_r[e] && !halted[e] && !final_sent_r[e] &&
          issued_r[e] != total_r[e] && new_pipe_r[e] < PIPE_MAX;
      final_need[e] = alloc_r[e] && !imm_r[e] && !td_r[e] && !final_sent_r[e] &&
          new_pipe_r[e] == '0 && (issued_r[e] == total_r[e] || stop_r[e] || fault_r[e] || ecc_r[e]);
      td_free_need[e] = alloc_r[e] && td_r[e] && new_pipe_r[e] == '0 && resend_pipe_r[e] == '0;
      imm_need[e] = alloc_r[e] && imm_r[e] && !td_r[e];
      house_req[e] = final_need[e] || td_free_need[e] || imm_need[e];
    end
  end

  assign o_stop = halted;

  // FREE ENTRY PICKS
  logic               msg_free_valid_r;
  logic [  MSG_W-1:0] msg_free_r;
  logic               fetch_alloc;
  logic               job_alloc;
  logic [    MSG_W:0] free_count_r;

  logic [NUM_MSG-1:0] msg_avail;
  logic               msg_avail_any;
  logic [  MSG_W-1:0] msg_first;

  // The entry taken this cycle is still marked free in alloc_r
  always_comb begin
    msg_avail = ~alloc_r[NUM_MSG-1:0];
    if (fetch_alloc) msg_avail[msg_free_r] = 1'b0;
    msg_avail_any = |msg_avail;
    msg_first = '0;
    for (int m = NUM_MSG - 1; m >= 0; m--) begin
      if (msg_avail[m]) msg_first = MSG_W'(m);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_free_valid_r <= 1'b0;
      msg_free_r       <= '0;
    end else begin
      msg_free_valid_r <= msg_avail_any;
      msg_free_r       <= msg_first;
    end
  end

  // SERVED JOBS
  logic                     job_free;
  kh_tx_entry_t             job_entry;
  logic         [NUM_W-1:0] job_total;
  logic         [ VI_W-1:0] job_vi;
  logic                     job_td;
  logic                     job_td_ecc;
  logic                     job_busy;
  logic         [JOB_W-1:0] job_free_r;
  logic                     reply_rd_en;
  logic         [JOB_W-1:0] reply_rd_job;
  kh_tx_reply_t             reply;
  logic                     reply_corrected;
  logic                     reply_uncorrectable;

  kh_tx_job #(
      .NUM_VI    (NUM_VI),
      .NUM_SERVED(NUM_SERVED)
  ) u_job (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_teardown       (i_teardown),
      .i_enable         (i_enable),
      .i_job_valid      (i_job_valid),
      .o_job_ready      (o_job_ready),
      .i_job            (i_job),
      .o_look_valid     (o_look_valid),
      .i_look_ready     (i_look_ready),
      .o_look_vi        (o_look_vi),
      .i_look_done      (i_look_done),
      .i_look_asid      (i_look_asid),
      .i_look_bad       (i_look_bad),
      .i_alloc          (alloc_r[NUM_ENT-1:NUM_MSG]),
      .i_free           (job_free),
      .o_alloc          (job_alloc),
      .o_alloc_job      (job_free_r),
      .o_entry          (job_entry),
      .o_total          (job_total),
      .o_vi             (job_vi),
      .o_td             (job_td),
      .o_td_ecc         (job_td_ecc),
      .o_busy           (job_busy),
      .i_reply_rd_en    (reply_rd_en),
      .i_reply_rd_job   (reply_rd_job),
      .o_reply          (reply),
      .o_reply_corrected(reply_corrected),
      .o_reply_bad      (reply_uncorrectable)
  );

  // Jobs win the table write port because kh_rx is already answered
  assign o_fetch_ready = msg_free_valid_r && !job_alloc;
  assign fetch_alloc   = i_fetch_valid && o_fetch_ready;
  assign o_free_count  = free_count_r;

  // New entry contents
  logic                     bad_desc;
  logic                     fetch_write;
  kh_tx_entry_t             fetch_entry;
  logic         [NUM_W-1:0] fetch_total;
  logic         [      7:0] fetch_status;
  logic         [ENT_W-1:0] fetch_ent;
  logic         [ENT_W-1:0] job_ent;

  always_comb begin
    bad_desc = (i_fetch.opcode != DESC_WRITE && i_fetch.opcode != DESC_READ) ||
        32'(i_fetch.remote_vi) >= NUM_VI || i_fetch.node == 16'hFFFF;
    fetch_write = i_fetch.opcode == DESC_WRITE;
    fetch_status = i_fetch.fault ? ST_SRC_FAULT : bad_desc ? ST_BAD_DESC : ST_OK;

    fetch_entry.cut_va = fetch_write ? i_fetch.remote_va : i_fetch.local_va;
    fetch_entry.other_va = fetch_write ? i_fetch.local_va : i_fetch.remote_va;
    fetch_entry.len = i_fetch.len;
    fetch_entry.node = i_fetch.node;
    fetch_entry.dst_vi = i_fetch.remote_vi;
    fetch_entry.src_vi = i_fetch.vi;
    fetch_entry.pdid = i_fetch.pdid;
    fetch_entry.asid = i_fetch.asid;
    fetch_entry.read_tag = '0;
    fetch_entry.peer_inc = '0;
    fetch_entry.cookie = i_fetch.cookie;
    fetch_entry.desc_index = i_fetch.index;
    fetch_entry.opcode = i_fetch.opcode;
    if (fetch_write) begin
      fetch_total = NUM_W'(({23'd0, fetch_entry.cut_va[PKT_SHIFT-1:0]} + 33'(i_fetch.len) +
                             33'((1 << PKT_SHIFT) - 1)) >> PKT_SHIFT);
    end else begin
      fetch_total = NUM_W'(({17'd0, fetch_entry.cut_va[CHUNK_SHIFT-1:0]} + 33'(i_fetch.len) +
                             33'((1 << CHUNK_SHIFT) - 1)) >> CHUNK_SHIFT);
    end

    fetch_ent = ENT_W'(msg_free_r);
    job_ent   = ENT_W'(NUM_MSG) + ENT_W'(job_free_r);
  end

  // TABLE RAM
  logic                     table_wr_en;
  logic         [ENT_W-1:0] table_wr_addr;
  kh_tx_entry_t             table_wr_data;
  logic                     table_rd_en;
  logic         [ENT_W-1:0] table_rd_addr;
  kh_tx_entry_t             table_rd_data;

  assign table_wr_en   = job_alloc || fetch_alloc;
  assign table_wr_addr = job_alloc ? job_ent : fetch_ent;
  assign table_wr_data = job_alloc ? job_entry : fetch_entry;

  // verilator lint_off UNUSEDSIGNAL
  logic table_rd_valid;  // every read is paired with its stage 1 item
  // verilator lint_on UNUSEDSIGNAL
  logic table_corrected;
  logic table_uncorrectable;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_ENT),
      .DATA_W ($bits(kh_tx_entry_t)),
      .OUT_REG(1'b0)
  ) u_table (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (table_wr_en),
      .i_wr_addr          (table_wr_addr),
      .i_wr_data          (table_wr_data),
      .i_rd_en            (table_rd_en),
      .i_rd_addr          (table_rd_addr),
      .o_rd_valid         (table_rd_valid),
      .o_rd_data          (table_rd_data),
      .o_err_corrected    (table_corrected),
      .o_err_uncorrectable(table_uncorrectable)
  );

  // Table ECC. A cancel does not use the word, and a word that failed once is not counted again.
  // A READ_ERR is built from the reply word and falls back to the table word only when the
  // reply word fails, so the table word is checked for it only then.
  logic                     s1_check_r;
  logic                     s1_known_r;
  logic                     s1_err_r;
  logic         [ENT_W-1:0] s1_entry_r;
  logic         [ VI_W-1:0] s1_vi_r;
  logic                     reply_used;
  logic                     reply_bad;
  logic                     reply_fixed;
  logic                     table_used;
  logic                     table_bad;
  logic                     table_fixed;
  logic                     entry_bad;
  kh_tx_entry_t             s1_entry;

  assign reply_used = s1_check_r && s1_err_r;
  assign reply_bad = reply_used && reply_uncorrectable;
  assign reply_fixed = reply_used && reply_corrected;
  assign table_used = s1_check_r && !s1_known_r && (!s1_err_r || reply_uncorrectable);
  assign table_bad = table_used && table_uncorrectable;
  assign table_fixed = table_used && table_corrected;
  assign entry_bad   = s1_check_r && (s1_known_r || table_uncorrectable) &&
      (!s1_err_r || reply_uncorrectable);

  always_comb begin
    s1_entry = table_rd_data;
    if (s1_err_r && !reply_uncorrectable) begin
      s1_entry          = '0;
      s1_entry.node     = reply.node;
      s1_entry.dst_vi   = reply.peer_vi;
      s1_entry.src_vi   = s1_vi_r;
      s1_entry.pdid     = reply.pdid;
      s1_entry.read_tag = reply.read_tag;
      s1_entry.peer_inc = reply.peer_inc;
      s1_entry.opcode   = OP_READ_RESP;
    end
  end

  // SCHEDULER PICKS
  logic             work_valid;
  logic [ENT_W-1:0] work_pick;
  logic             work_accept;
  logic             house_valid;
  logic [ENT_W-1:0] house_pick;
  logic             house_accept;

  kh_prio_enc2 #(
      .N    (NUM_ENT),
      .GROUP(16)
  ) u_work_pick (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (work_req),
      .i_accept(work_accept),
      .o_valid (work_valid),
      .o_index (work_pick)
  );

  kh_prio_enc2 #(
      .N    (NUM_ENT),
      .GROUP(16)
  ) u_house_pick (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (house_req),
      .i_accept(house_accept),
      .o_valid (house_valid),
      .o_index (house_pick)
  );

  // STAGE 0: ONE ITEM PER CYCLE
  logic                    s0_valid;
  kh_tx_item_t             s0;
  logic                    credit_ok;

  logic        [ENT_W-1:0] done_ent;
  logic                    done_match;
  logic        [      7:0] done_status;
  logic        [ENT_W-1:0] rs_ent;
  logic                    rs_alive;
  logic        [ RC_W-1:0] rs_chunk;
  logic                    house_ok;
  logic                    td_err;  // a torn-down served job tells its initiator
  logic                    final_free;
  logic                    free_en;
  logic        [ENT_W-1:0] free_ent;
  logic                    final_load;
  logic                    final_valid_r;
  kh_final_t               final_r;

  assign done_ent = ENT_W'(i_msg_done.slot);
  assign done_match = 32'(i_msg_done.slot) < NUM_ENT && alloc_r[done_ent] &&
      gen_r[done_ent] == i_msg_done.gen && !imm_r[done_ent];
  assign done_status = ecc_r[done_ent] ? ST_ECC :
      fault_first_r[done_ent] ? ST_SRC_FAULT : i_msg_done.status;
  assign rs_ent = ENT_W'(i_resend.owner.slot);
  assign rs_alive = 32'(i_resend.owner.slot) < NUM_ENT && alloc_r[rs_ent] && !imm_r[rs_ent] &&
      !halted[rs_ent];
  assign rs_chunk = RC_W'(i_resend.owner.number);
  assign final_free = !final_valid_r || i_final_ready;
  assign td_err = kind_r[house_pick] == EK_SERVED && !imm_r[house_pick];
  assign house_ok = house_valid && house_req[house_pick] &&
      ((td_free_need[house_pick] && (!td_err || credit_ok)) || (imm_need[house_pick] && credit_ok) ||
       (final_need[house_pick] && final_free));

  always_comb begin
    s0_valid = 1'b0;
    s0 = '0;
    o_msg_done_ready = 1'b0;
    o_resend_ready = 1'b0;
    house_accept = 1'b0;
    work_accept = 1'b0;
    free_en = 1'b0;
    free_ent = '0;
    final_load = 1'b0;
    if (i_msg_done_valid) begin
      o_msg_done_ready = credit_ok;
      if (credit_ok && done_match) begin
        free_en = 1'b1;
        free_ent = done_ent;
        s0.entry = 8'(done_ent);
        s0.gen = i_msg_done.gen;
        s0.ekind = kind_r[done_ent];
        s0.status = done_status;
        if (!td_r[done_ent]) begin
          if (kind_r[done_ent] != EK_SERVED) begin
            s0_valid = 1'b1;
            s0.kind  = IT_CQ;
          end else if (done_status != ST_OK) begin
            s0_valid = 1'b1;
            s0.kind  = IT_ERR;
          end
        end
      end
    end else if (i_resend_valid) begin
      o_resend_ready = credit_ok;
      s0_valid = credit_ok;
      s0.kind = rs_alive ? IT_RESEND : IT_CANCEL;
      s0.entry = 8'(rs_ent);
      s0.gen = gen_r[rs_ent];
      s0.ekind = kind_r[rs_ent];
      s0.resend = i_resend;
      s0.number = i_resend.owner.kind == OWN_CHUNK ? chunk_number_r[rs_chunk] :
          i_resend.owner.number;
      s0.read_tag = {chunk_gen_r[rs_chunk], 8'(rs_chunk)};
    end else if (house_ok) begin
      house_accept = 1'b1;
      s0.entry = 8'(house_pick);
      s0.gen = gen_r[house_pick];
      s0.ekind = kind_r[house_pick];
      s0.status = imm_status_r[house_pick];
      if (td_free_need[house_pick]) begin
        free_en   = 1'b1;
        free_ent  = house_pick;
        s0_valid  = td_err;
        s0.kind   = IT_ERR;
        s0.status = td_ecc_r[house_pick] ? 8'(ST_ECC) : 8'(ST_PROT);
      end else if (imm_need[house_pick]) begin
        free_en  = 1'b1;
        free_ent = house_pick;
        s0_valid = kind_r[house_pick] != EK_SERVED;
        s0.kind  = IT_CQ;
      end else begin
        final_load = 1'b1;
      end
    end else if (work_valid && work_req[work_pick] && credit_ok) begin
      work_accept = 1'b1;
      s0_valid = 1'b1;
      s0.kind = IT_NEW;
      s0.entry = 8'(work_pick);
      s0.gen = gen_r[work_pick];
      s0.ekind = kind_r[work_pick];
      s0.number = issued_r[work_pick];
    end
  end

  // Side fields of the item, from the entry flops
  kh_tx_item_t s0_item;

  always_comb begin
    s0_item = s0;
    s0_item.vi = vi_r[ENT_W'(s0.entry)];
    s0_item.ecc_known = ecc_r[ENT_W'(s0.entry)] || (table_bad && s1_entry_r == ENT_W'(s0.entry));
  end

  assign job_free      = free_en && 32'(free_ent) >= NUM_MSG;
  assign o_err_issue   = s0_valid && s0.kind == IT_ERR;
  assign table_rd_en   = s0_valid;
  assign table_rd_addr = ENT_W'(s0.entry);
  assign reply_rd_en   = s0_valid && s0.kind == IT_ERR;
  assign reply_rd_job  = JOB_W'(ENT_W'(s0.entry) - ENT_W'(NUM_MSG));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_check_r <= 1'b0;
    end else begin
      s1_check_r <= s0_valid && s0.kind != IT_CANCEL;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_known_r <= s0_item.ecc_known;
    s1_err_r   <= s0.kind == IT_ERR;
    s1_entry_r <= ENT_W'(s0.entry);
    s1_vi_r    <= s0_item.vi;
  end

  // Only the fields that can change are registered, so no report flop holds a constant
  localparam int REPORT_IDX_W = MSG_W > JOB_W ? MSG_W : JOB_W;

  logic [   ECC_CNT_W-1:0] report_corrected_r;
  logic [   ECC_CNT_W-1:0] report_uncorrected_r;
  logic                    report_job_r;
  logic [REPORT_IDX_W-1:0] report_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_corrected_r   <= '0;
      report_uncorrected_r <= '0;
      report_job_r         <= 1'b0;
      report_index_r       <= '0;
    end else begin
      report_corrected_r <= ECC_CNT_W'(table_fixed) + ECC_CNT_W'(reply_fixed);
      report_uncorrected_r <= ECC_CNT_W'(table_bad) + ECC_CNT_W'(reply_bad);
      report_job_r <= 32'(s1_entry_r) >= NUM_MSG;
      report_index_r       <= 32'(s1_entry_r) < NUM_MSG ? REPORT_IDX_W'(s1_entry_r) :
          REPORT_IDX_W'(s1_entry_r - ENT_W'(NUM_MSG));
    end
  end

  always_comb begin
    o_ecc             = '0;
    o_ecc.corrected   = report_corrected_r;
    o_ecc.uncorrected = report_uncorrected_r;
    if (report_uncorrected_r != '0) begin
      o_ecc.ram   = report_job_r ? ECC_RAM_TX_JOB : ECC_RAM_TX_MSG;
      o_ecc.index = ECC_INDEX_W'(report_index_r);
    end
  end

  // Final count register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
    end else if (final_load) begin
      final_valid_r <= 1'b1;
    end else if (i_final_ready) begin
      final_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (final_load) begin
      final_r.slot  <= 8'(house_pick);
      final_r.gen   <= gen_r[house_pick];
      final_r.count <= launched_r[house_pick];
    end
  end

  assign o_final_valid = final_valid_r;
  assign o_final = final_r;
  assign o_msg_stop_ready = i_rst_n;

  // ENTRY UPDATES
  logic ev_new;
  logic ev_resent;
  logic [ENT_W-1:0] ev_ent;

  assign ev_ent = ENT_W'(i_event.entry);
  assign ev_new = i_event_valid && (i_event.kind == EV_LAUNCH || i_event.kind == EV_DROP);
  assign ev_resent = i_event_valid && i_event.kind == EV_RESENT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r       <= '0;
      gen_r         <= '0;
      new_pipe_r    <= '0;
      resend_pipe_r <= '0;
      free_count_r  <= (MSG_W + 1)'(NUM_MSG);
    end else begin
      free_count_r <= free_count_r - (MSG_W + 1)'(fetch_alloc) +
          (MSG_W + 1)'(free_en && 32'(free_ent) < NUM_MSG);
      for (int e = 0; e < NUM_ENT; e++) begin
        new_pipe_r[e] <= new_pipe_r[e] +
            PIPE_W'(s0_valid && s0.kind == IT_NEW && ENT_W'(s0.entry) == ENT_W'(e)) -
            PIPE_W'(ev_new && ev_ent == ENT_W'(e));
        resend_pipe_r[e] <= resend_pipe_r[e] +
            PIPE_W'(s0_valid && s0.kind == IT_RESEND && ENT_W'(s0.entry) == ENT_W'(e)) -
            PIPE_W'(ev_resent && ev_ent == ENT_W'(e));
      end
      if (free_en) begin
        alloc_r[free_ent] <= 1'b0;
      end
      if (fetch_alloc) begin
        alloc_r[fetch_ent] <= 1'b1;
        gen_r[fetch_ent]   <= gen_r[fetch_ent] + 1'b1;
      end
      if (job_alloc) begin
        alloc_r[job_ent] <= 1'b1;
        gen_r[job_ent]   <= gen_r[job_ent] + 1'b1;
      end
    end
  end

  logic td_now;
  assign td_now = i_teardown.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r        <= '0;
      fault_r       <= '0;
      fault_first_r <= '0;
      final_sent_r  <= '0;
      td_r          <= '0;
      td_ecc_r      <= '0;
      ecc_r         <= '0;
      imm_r         <= '0;
    end else begin
      for (int e = 0; e < NUM_ENT; e++) begin
        if (td_now && alloc_r[e] && vi_r[e] == i_teardown.vi) begin
          td_r[e]     <= 1'b1;
          td_ecc_r[e] <= i_teardown.ecc;
        end
      end
      if (i_msg_stop_valid && 32'(i_msg_stop.slot) < NUM_ENT &&
          alloc_r[ENT_W'(i_msg_stop.slot)] && gen_r[ENT_W'(i_msg_stop.slot)] == i_msg_stop.gen) begin
        stop_r[ENT_W'(i_msg_stop.slot)] <= 1'b1;
      end
      if (i_event_valid && i_event.fault) begin
        fault_r[ev_ent] <= 1'b1;
        if (!stop_r[ev_ent] && !fault_r[ev_ent]) fault_first_r[ev_ent] <= 1'b1;
      end
      if (final_load) final_sent_r[house_pick] <= 1'b1;
      if (table_bad) ecc_r[s1_entry_r] <= 1'b1;
      if (fetch_alloc) begin
        stop_r[fetch_ent]        <= 1'b0;
        fault_r[fetch_ent]       <= 1'b0;
        fault_first_r[fetch_ent] <= 1'b0;
        final_sent_r[fetch_ent]  <= 1'b0;
        td_r[fetch_ent]          <= td_now && i_teardown.vi == i_fetch.vi;
        td_ecc_r[fetch_ent]      <= 1'b0;
        ecc_r[fetch_ent]         <= 1'b0;
        imm_r[fetch_ent]         <= i_fetch.fault || bad_desc || i_fetch.len == '0;
      end
      if (job_alloc) begin
        stop_r[job_ent] <= 1'b0;
        fault_r[job_ent] <= 1'b0;
        fault_first_r[job_ent] <= 1'b0;
        final_sent_r[job_ent] <= 1'b0;
        td_r[job_ent] <= job_td;
        td_ecc_r[job_ent] <= job_td_ecc;
        imm_r[job_ent] <= job_total == '0;
        ecc_r[job_ent] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (work_accept) issued_r[work_pick] <= issued_r[work_pick] + 1'b1;
    if (i_event_valid && i_event.kind == EV_LAUNCH) begin
      launched_r[ev_ent] <= launched_r[ev_ent] + 1'b1;
    end
    if (i_event_valid && i_event.chunk) begin
      chunk_number_r[RC_W'(i_event.chunk_index)] <= i_event.number;
      chunk_gen_r[RC_W'(i_event.chunk_index)]    <= i_event.chunk_gen;
    end
    if (fetch_alloc) begin
      kind_r[fetch_ent]       <= fetch_write ? EK_WRITE : EK_READ;
      vi_r[fetch_ent]         <= i_fetch.vi;
      total_r[fetch_ent]      <= fetch_total;
      issued_r[fetch_ent]     <= '0;
      launched_r[fetch_ent]   <= '0;
      imm_status_r[fetch_ent] <= fetch_status;
    end
    if (job_alloc) begin
      kind_r[job_ent]       <= EK_SERVED;
      vi_r[job_ent]         <= job_vi;
      total_r[job_ent]      <= job_total;
      issued_r[job_ent]     <= '0;
      launched_r[job_ent]   <= '0;
      imm_status_r[job_ent] <= ST_OK;
    end
  end

  // PLAN STAGES AND OUTPUT QUEUES
  logic plan_busy;

  kh_tx_plan #(
      .NUM_VI    (NUM_VI),
      .NUM_ENT   (NUM_ENT),
      .NUM_RCHUNK(NUM_RCHUNK)
  ) u_plan (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_item_valid(s0_valid),
      .i_item      (s0_item),
      .i_entry     (s1_entry),
      .i_entry_bad (entry_bad),
      .o_err_drop  (o_err_drop),
      .o_credit_ok (credit_ok),
      .o_busy      (plan_busy),
      .o_plan_valid(o_plan_valid),
      .i_plan_ready(i_plan_ready),
      .o_plan      (o_plan),
      .o_rec_valid (o_rec_valid),
      .i_rec_ready (i_rec_ready),
      .o_rec       (o_rec),
      .o_log_valid (o_log_valid),
      .i_log_ready (i_log_ready),
      .o_log       (o_log),
      .o_log_lost  (o_log_lost)
  );

  // TEARDOWN
  always_comb begin
    o_td_busy = plan_busy || job_busy;
    for (int e = 0; e < NUM_ENT; e++) begin
      if (alloc_r[e] && vi_r[e] == i_td_vi) o_td_busy = 1'b1;
    end
  end

  // ASSERTIONS
  a_final_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_final_valid && !i_final_ready |=> o_final_valid && $stable(
      o_final
  ));
  a_event_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid && i_event.kind != EV_RESENT |-> alloc_r[ev_ent] && new_pipe_r[ev_ent] != '0);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_alloc |-> !alloc_r[fetch_ent]);
  a_job_freed_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_free |-> new_pipe_r[free_ent] == '0 && resend_pipe_r[free_ent] == '0);
  a_err_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_valid && s0.kind == IT_ERR |-> 32'(s0.entry) >= NUM_MSG);

endmodule
