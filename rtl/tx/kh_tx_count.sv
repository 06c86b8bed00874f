// Generation and packet counts of the table entries.
module kh_tx_count
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_MSG = LARGE_NUM_MSG,
    parameter int NUM_SERVED = LARGE_NUM_SERVED,
    localparam int NUM_ENT = NUM_MSG + NUM_SERVED,
    localparam int ENT_W = $clog2(NUM_ENT),
    localparam int MSG_W = $clog2(NUM_MSG),
    localparam int JOB_W = NUM_SERVED > 1 ? $clog2(NUM_SERVED) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_fetch_alloc,
    input logic [MSG_W-1:0] i_fetch_msg,
    input logic [NUM_W-1:0] i_fetch_total,
    input logic             i_job_alloc,
    input logic [JOB_W-1:0] i_job,
    input logic [NUM_W-1:0] i_job_total,

    input  logic                    i_work_take,
    input  logic        [ENT_W-1:0] i_work_ent,
    output logic        [NUM_W-1:0] o_work_number,
    input  logic        [ENT_W-1:0] i_house_ent,
    output logic        [NUM_W-1:0] o_house_launched,
    input  logic                    i_launch,
    input  logic        [ENT_W-1:0] i_launch_ent,
    // verilator lint_off UNUSEDSIGNAL
    input  kh_msg_ref_t             i_stop,            // the dead bit is taken in kh_tx_ent
    // verilator lint_on UNUSEDSIGNAL
    output logic                    o_stop_gen_match,

    output logic [NUM_ENT-1:0][15:0] o_gen,
    output logic [NUM_ENT-1:0]       o_more  // packets left to issue
);

  function automatic logic [NUM_ENT-1:0] decode(input logic valid, input logic [ENT_W-1:0] index);
    for (int e = 0; e < NUM_ENT; e++) begin
      decode[e] = valid && index == ENT_W'(e);
    end
  endfunction

  // STATE
  logic [NUM_ENT-1:0][     15:0] gen_r;
  logic [NUM_ENT-1:0][NUM_W-1:0] total_r;
  logic [NUM_ENT-1:0][NUM_W-1:0] issued_r;
  logic [NUM_ENT-1:0]            more_r;  // issued_r below total_r
  logic [NUM_ENT-1:0][NUM_W-1:0] launched_r;

  assign o_gen  = gen_r;
  assign o_more = more_r;

  // SHARED READS
  logic [NUM_W-1:0] work_total;
  logic [NUM_W-1:0] work_next;
  logic [NUM_W-1:0] launch_next;
  logic [     15:0] fetch_gen_next;
  logic [     15:0] job_gen_next;

  assign o_work_number = issued_r[i_work_ent];
  assign work_total = total_r[i_work_ent];
  assign work_next = o_work_number + 1'b1;
  assign o_house_launched = launched_r[i_house_ent];
  assign launch_next = launched_r[i_launch_ent] + 1'b1;
  assign fetch_gen_next = gen_r[i_fetch_msg] + 1'b1;
  assign job_gen_next = gen_r[NUM_MSG+32'(i_job)] + 1'b1;
  assign o_stop_gen_match = gen_r[ENT_W'(i_stop.slot)] == i_stop.gen;

  // WRITE ENABLES
  logic [NUM_ENT-1:0] alloc_hit;
  logic [NUM_ENT-1:0] work_hit;
  logic [NUM_ENT-1:0] launch_hit;

  always_comb begin
    alloc_hit = '0;
    alloc_hit[NUM_MSG-1:0] = NUM_MSG'(decode(i_fetch_alloc, ENT_W'(i_fetch_msg)));
    alloc_hit[NUM_ENT-1:NUM_MSG] = NUM_SERVED'(decode(i_job_alloc, ENT_W'(i_job)));
    work_hit = decode(i_work_take, i_work_ent);
    launch_hit = decode(i_launch, i_launch_ent);
  end

  // UPDATES
  // Entries below NUM_MSG are messages and the rest are jobs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENT; e++) begin
        if (alloc_hit[e]) gen_r[e] <= e < NUM_MSG ? fetch_gen_next : job_gen_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENT; e++) begin
      if (alloc_hit[e]) begin
        total_r[e]    <= e < NUM_MSG ? i_fetch_total : i_job_total;
        issued_r[e]   <= '0;
        more_r[e]     <= e < NUM_MSG ? i_fetch_total != '0 : i_job_total != '0;
        launched_r[e] <= '0;
      end else begin
        if (work_hit[e]) begin
          issued_r[e] <= work_next;
          more_r[e]   <= work_next != work_total;
        end
        if (launch_hit[e]) launched_r[e] <= launch_next;
      end
    end
  end

  // ASSERTIONS
  a_more :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_work_take |-> more_r[i_work_ent] == (issued_r[i_work_ent] != total_r[i_work_ent]));

endmodule
