// Served read job intake, owner ASID lookup and the protected reply word of each job.
module kh_tx_job
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_SERVED = LARGE_NUM_SERVED,
    localparam int JOB_W = $clog2(NUM_SERVED)
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input kh_teardown_t              i_teardown,
    input logic         [NUM_VI-1:0] i_enable,

    input  logic           i_job_valid,
    output logic           o_job_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  kh_served_job_t i_job,        // the request path is not needed to serve it
    // verilator lint_on UNUSEDSIGNAL

    // Owner ASID of each served job, read from the context RAM
    output logic              o_look_valid,
    input  logic              i_look_ready,
    output logic [  VI_W-1:0] o_look_vi,
    input  logic              i_look_done,
    input  logic [ASID_W-1:0] i_look_asid,
    input  logic              i_look_bad,

    // Job entries of the table
    input  logic         [NUM_SERVED-1:0] i_alloc,
    input  logic                          i_free,
    output logic                          o_alloc,
    output logic         [     JOB_W-1:0] o_alloc_job,
    output kh_tx_entry_t                  o_entry,
    output logic         [     NUM_W-1:0] o_total,
    output logic         [      VI_W-1:0] o_vi,
    output logic                          o_td,         // starts torn down
    output logic                          o_td_ecc,
    output logic                          o_busy,

    // Reply word, read for a READ_ERR
    input  logic                     i_reply_rd_en,
    input  logic         [JOB_W-1:0] i_reply_rd_job,
    output kh_tx_reply_t             o_reply,
    output logic                     o_reply_corrected,
    output logic                     o_reply_bad
);

  localparam int VI_IDX_W = $clog2(NUM_VI);
  localparam int HOLD_DEPTH = 2;

  // FREE JOB PICK
  logic                  free_valid_r;
  logic [     JOB_W-1:0] free_r;
  logic [NUM_SERVED-1:0] avail;
  logic                  avail_any;
  logic [     JOB_W-1:0] first;

  // The job taken this cycle is still marked free in i_alloc
  always_comb begin
    avail = ~i_alloc;
    if (o_alloc) avail[free_r] = 1'b0;
  end

  kh_first_set #(
      .N(NUM_SERVED)
  ) u_first (
      .i_req  (avail),
      .o_valid(avail_any),
      .o_index(first)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_r       <= '0;
    end else begin
      free_valid_r <= avail_any;
      free_r       <= first;
    end
  end

  // INTAKE
  // A job waits for its ASID lookup, so o_job_ready counts the free job entries against the
  // jobs already taken but not yet written.
  logic                                      job_take;
  logic                                      hold_in_ready;
  logic                                      hold_valid;
  kh_served_job_t                            hold_job;
  logic           [$clog2(HOLD_DEPTH+1)-1:0] hold_count;
  logic                                      look_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  kh_served_job_t                            look_job_r;  // the request path is not needed
  // verilator lint_on UNUSEDSIGNAL
  logic           [                 JOB_W:0] free_count_r;
  logic           [                 JOB_W:0] jobs_held;

  assign jobs_held = (JOB_W + 1)'(hold_count) + (JOB_W + 1)'(look_valid_r);
  assign o_job_ready = i_rst_n && hold_in_ready && free_count_r > jobs_held;
  assign job_take = i_job_valid && o_job_ready;

  kh_fifo #(
      .WIDTH($bits(kh_served_job_t)),
      .DEPTH(HOLD_DEPTH)
  ) u_job_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_take),
      .o_ready(hold_in_ready),
      .i_data (i_job),
      .o_valid(hold_valid),
      .i_ready(i_look_ready),
      .o_data (hold_job),
      .o_count(hold_count)
  );

  assign o_look_valid = hold_valid;
  assign o_look_vi = hold_job.vi;
  assign o_busy = hold_valid || look_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
      free_count_r <= (JOB_W + 1)'(NUM_SERVED);
    end else begin
      look_valid_r <= hold_valid && i_look_ready;
      free_count_r <= free_count_r - (JOB_W + 1)'(o_alloc) + (JOB_W + 1)'(i_free);
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_valid && i_look_ready) look_job_r <= hold_job;
  end

  // NEW ENTRY
  assign o_alloc = i_look_done;
  assign o_alloc_job = free_r;
  assign o_vi = look_job_r.vi;

  always_comb begin
    o_entry.cut_va = look_job_r.dst_va;
    o_entry.other_va = look_job_r.src_va;
    o_entry.len = look_job_r.len;
    o_entry.node = look_job_r.peer_node;
    o_entry.dst_vi = look_job_r.peer_vi;
    o_entry.src_vi = look_job_r.vi;
    o_entry.pdid = look_job_r.pdid;
    o_entry.asid = i_look_asid;
    o_entry.read_tag = look_job_r.read_tag;
    o_entry.peer_inc = look_job_r.peer_inc;
    o_entry.cookie = '0;
    o_entry.desc_index = '0;
    o_entry.opcode = OP_READ_RESP;
    o_entry.alloc_time = '0;  // stamped at the table write
    o_total = NUM_W'(({23'd0, look_job_r.dst_va[PKT_SHIFT-1:0]} + 33'(look_job_r.len) +
                      33'((1 << PKT_SHIFT) - 1)) >> PKT_SHIFT);
    o_td = (i_teardown.valid && i_teardown.vi == look_job_r.vi) ||
        !i_enable[VI_IDX_W'(look_job_r.vi)] || i_look_bad;
    o_td_ecc = (i_teardown.valid && i_teardown.ecc && i_teardown.vi == look_job_r.vi) || i_look_bad;
  end

  // REPLY RAM
  kh_tx_reply_t reply_wr_data;

  assign reply_wr_data = '{
          node: look_job_r.peer_node,
          peer_vi: look_job_r.peer_vi,
          pdid: look_job_r.pdid,
          peer_inc: look_job_r.peer_inc,
          read_tag: look_job_r.read_tag
      };

  // verilator lint_off UNUSEDSIGNAL
  logic reply_rd_valid;  // every read is paired with its READ_ERR item
  // verilator lint_on UNUSEDSIGNAL

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_SERVED),
      .DATA_W ($bits(kh_tx_reply_t)),
      .OUT_REG(1'b0)
  ) u_reply (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (o_alloc),
      .i_wr_addr          (free_r),
      .i_wr_data          (reply_wr_data),
      .i_rd_en            (i_reply_rd_en),
      .i_rd_addr          (i_reply_rd_job),
      .o_rd_valid         (reply_rd_valid),
      .o_rd_data          (o_reply),
      .o_err_corrected    (o_reply_corrected),
      .o_err_uncorrectable(o_reply_bad)
  );

  // ASSERTIONS
  a_look_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look_done |-> look_valid_r);
  a_job_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> free_valid_r);
  a_job_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> !i_alloc[free_r]);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_count_r) <= NUM_SERVED);
  a_reply_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reply_rd_en |-> !(o_alloc && i_reply_rd_job == free_r));

endmodule
