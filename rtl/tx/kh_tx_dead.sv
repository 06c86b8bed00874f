// Deadlines of messages and served jobs whose final count has gone to kh_rel.
module kh_tx_dead
  import kh_pkg::*;
#(
    parameter  int NUM_ENT = LARGE_NUM_MSG + LARGE_NUM_SERVED,
    localparam int ENT_W   = $clog2(NUM_ENT)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [    TICK_W-1:0] i_tick,     // TIME in units of 256 cycles
    input logic [DEADLINE_W-1:0] i_deadline,

    // Entry events
    input logic                     i_arm,
    input logic [  ENT_W-1:0]       i_arm_ent,
    input logic [       15:0]       i_arm_gen,
    input logic                     i_alloc_valid,
    input logic [  ENT_W-1:0]       i_alloc_ent,
    input logic                     i_job_alloc_valid,
    input logic [  ENT_W-1:0]       i_job_alloc_ent,
    input logic                     i_free,
    input logic [  ENT_W-1:0]       i_free_ent,
    input logic [NUM_ENT-1:0]       i_alloc,
    input logic [NUM_ENT-1:0]       i_td,
    input logic [NUM_ENT-1:0][15:0] i_gen,

    // Done events: kh_rel first, then the deadline
    input  logic         i_done_valid,
    output logic         o_done_ready,
    input  kh_msg_done_t i_done,
    output logic         o_done_valid,
    input  logic         i_done_ready,
    output kh_msg_done_t o_done,

    // ECC
    output logic             o_corrected,
    output logic             o_bad,
    output logic [ENT_W-1:0] o_bad_ent
);

  // ARMED BITS
  // The final count can still wait in its register when a teardown frees the entry, so an arm
  // counts only for the allocated entry of its generation, and every allocation clears the bit.
  logic [NUM_ENT-1:0] armed_r;
  logic               arm_ok;

  assign arm_ok = i_arm && 32'(i_arm_ent) < NUM_ENT && i_alloc[i_arm_ent] && !i_td[i_arm_ent] &&
      i_gen[i_arm_ent] == i_arm_gen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENT; e++) begin
        if ((i_free && i_free_ent == ENT_W'(e)) || (i_alloc_valid && i_alloc_ent == ENT_W'(e)) ||
            (i_job_alloc_valid && i_job_alloc_ent == ENT_W'(e))) begin
          armed_r[e] <= 1'b0;
        end else if (arm_ok && i_arm_ent == ENT_W'(e)) begin
          armed_r[e] <= 1'b1;
        end
      end
    end
  end

  // SWEEP
  logic req_valid_r;
  logic [ENT_W-1:0] req_ent_r;
  logic [15:0] req_gen_r;
  logic req_load;
  logic req_take;
  logic check_valid;
  logic check_expired;
  logic check_corrected;
  logic check_bad;
  logic [ENT_W-1:0] check_ent_r;  // verdict stage register of u_sweep
  logic check_used;
  logic check_fire;
  logic check_lost;  // expired while the request is held
  logic wr_en;
  logic [ENT_W-1:0] wr_ent;
  logic [TICK_W-1:0] wr_stamp;
  logic [ENT_W-1:0] rd_ent;
  logic rd_valid;
  logic [TICK_W-1:0] rd_stamp;
  logic rd_corrected;
  logic rd_bad;

  // The pointer waits while the request is held, and an expired verdict that finds the request
  // held takes it back to its entry. The arm takes the write port ahead of a repair.
  kh_deadline_sweep #(
      .NUM_ENT(NUM_ENT),
      .STAMP_W(TICK_W)
  ) u_sweep (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (i_tick),
      .i_limit          (TICK_W'(i_deadline >> TICK_SHIFT)),
      .i_stamp_valid    (arm_ok),
      .i_stamp_ent      (i_arm_ent),
      .i_hold           (req_valid_r),
      .i_rewind         (check_lost),
      .o_ram_wr_en      (wr_en),
      .o_ram_wr_ent     (wr_ent),
      .o_ram_wr_stamp   (wr_stamp),
      .o_ram_rd_ent     (rd_ent),
      .i_ram_rd_valid   (rd_valid),
      .i_ram_rd_stamp   (rd_stamp),
      .i_ram_corrected  (rd_corrected),
      .i_ram_bad        (rd_bad),
      .o_check_valid    (check_valid),
      .o_check_ent      (check_ent_r),
      .o_check_expired  (check_expired),
      .o_check_corrected(check_corrected),
      .o_check_bad      (check_bad),
      .i_check_used     (check_used)
  );

  // DEADLINE RAM
  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_ENT),
      .DATA_W (TICK_W),
      .OUT_REG(1'b0)
  ) u_stamp (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_en),
      .i_wr_addr          (wr_ent),
      .i_wr_data          (wr_stamp),
      .i_rd_en            (1'b1),
      .i_rd_addr          (rd_ent),
      .o_rd_valid         (rd_valid),
      .o_rd_data          (rd_stamp),
      .o_err_corrected    (rd_corrected),
      .o_err_uncorrectable(rd_bad)
  );

  // The armed bit is read now, so an entry freed since its read is skipped
  assign check_used = check_valid && armed_r[check_ent_r] && i_alloc[check_ent_r] &&
      !i_td[check_ent_r];
  assign check_fire = check_used && check_expired;
  assign check_lost = check_fire && req_valid_r;
  assign req_load = check_fire && !req_valid_r;

  // DONE REQUEST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_load) begin
      req_valid_r <= 1'b1;
    end else if (req_take) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_ent_r <= check_ent_r;
      req_gen_r <= i_gen[check_ent_r];
    end
  end

  // A done from kh_rel in the same cycle goes first. The request then meets a freed or reused
  // entry and the scheduler drops it on the generation check.
  assign o_done_valid = i_done_valid || req_valid_r;
  assign o_done_ready = i_done_valid && i_done_ready;
  assign req_take = req_valid_r && !i_done_valid && i_done_ready;

  always_comb begin
    if (i_done_valid) begin
      o_done = i_done;
    end else begin
      o_done = '{slot: 8'(req_ent_r), gen: req_gen_r, status: ST_ECC};
    end
  end

  assign o_corrected = check_used && check_corrected;
  assign o_bad       = check_used && check_bad;
  assign o_bad_ent   = check_ent_r;

  // ASSERTIONS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid_r && !req_take |=> req_valid_r && $stable(
      req_ent_r
  ) && $stable(
      req_gen_r
  ));
  a_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_ready |-> i_done_valid);
  a_req_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_fire |-> req_load || check_lost);

endmodule
