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

  // SWEEP POINTER
  logic [ENT_W-1:0] sweep_r;
  logic [ENT_W-1:0] sweep_next;
  logic [TICK_W-1:0] limit_r;
  logic req_valid_r;
  logic [ENT_W-1:0] req_ent_r;
  logic [15:0] req_gen_r;
  logic req_load;
  logic req_take;
  logic check_valid_r;
  logic check_expired_r;
  logic check_corrected_r;
  logic check_bad_r;
  logic [ENT_W-1:0] check_ent_r;
  logic check_used;
  logic check_fire;
  logic check_lost;  // expired while the request is held

  assign sweep_next = 32'(sweep_r) == NUM_ENT - 1 ? '0 : sweep_r + ENT_W'(1);

  // An expired verdict that finds the request held takes the pointer back to its entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (check_lost) begin
      sweep_r <= check_ent_r;
    end else if (!req_valid_r) begin
      sweep_r <= sweep_next;
    end
  end

  // Two rounded stamps can make the age one tick long, so one tick is added to the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else begin
      limit_r <= TICK_W'(i_deadline >> TICK_SHIFT) + TICK_W'(1);
    end
  end

  // DEADLINE RAM
  logic              wr_en;
  logic [ ENT_W-1:0] wr_ent;
  logic              repair;
  logic              rd_valid;
  logic [TICK_W-1:0] rd_stamp;
  logic              rd_corrected;
  logic              rd_bad;

  // The arm takes the write port first, and a repair that loses is found again a pass later
  assign repair = check_used && check_bad_r && !arm_ok;
  assign wr_en  = arm_ok || repair;
  assign wr_ent = arm_ok ? i_arm_ent : check_ent_r;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_ENT),
      .DATA_W (TICK_W),
      .OUT_REG(1'b0)
  ) u_stamp (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_en),
      .i_wr_addr          (wr_ent),
      .i_wr_data          (i_tick),
      .i_rd_en            (1'b1),
      .i_rd_addr          (sweep_r),
      .o_rd_valid         (rd_valid),
      .o_rd_data          (rd_stamp),
      .o_err_corrected    (rd_corrected),
      .o_err_uncorrectable(rd_bad)
  );

  // READ STAGE
  // A word written in the read cycle or the cycle after comes out old, so its verdict is dropped.
  logic [ENT_W-1:0] read_ent_r;
  logic             read_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_hit_r <= 1'b0;
    end else begin
      read_hit_r <= wr_en && wr_ent == sweep_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_ent_r <= sweep_r;
  end

  // VERDICT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r     <= 1'b0;
      check_expired_r   <= 1'b0;
      check_corrected_r <= 1'b0;
      check_bad_r       <= 1'b0;
    end else begin
      check_valid_r     <= rd_valid && !read_hit_r && !(wr_en && wr_ent == read_ent_r);
      check_expired_r   <= !rd_bad && TICK_W'(i_tick - rd_stamp) > limit_r;
      check_corrected_r <= rd_corrected;
      check_bad_r       <= rd_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    check_ent_r <= read_ent_r;
  end

  // The armed bit is read now, so an entry freed since its read is skipped
  assign check_used = check_valid_r && armed_r[check_ent_r] && i_alloc[check_ent_r] &&
      !i_td[check_ent_r];
  assign check_fire = check_used && check_expired_r;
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

  assign o_corrected = check_used && check_corrected_r;
  assign o_bad       = check_used && check_bad_r;
  assign o_bad_ent   = check_ent_r;

  // ASSERTIONS
  a_sweep_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sweep_r) < NUM_ENT);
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
