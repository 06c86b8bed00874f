// Sweep of a SECDED launch stamp RAM that finds expired entries.
module kh_deadline_sweep #(
    parameter  int NUM_ENT = 64,
    parameter  int STAMP_W = 24,
    localparam int ENT_W   = $clog2(NUM_ENT)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [STAMP_W-1:0] i_now,
    input logic [STAMP_W-1:0] i_limit,  // deadline in stamp units

    // Stamp and pointer control
    input logic             i_stamp_valid,
    input logic [ENT_W-1:0] i_stamp_ent,
    input logic             i_hold,         // pointer stays on its entry
    input logic             i_rewind,       // pointer goes back to the verdict entry

    // Stamp RAM, read every cycle
    output logic               o_ram_wr_en,
    output logic [  ENT_W-1:0] o_ram_wr_ent,
    output logic [STAMP_W-1:0] o_ram_wr_stamp,
    output logic [  ENT_W-1:0] o_ram_rd_ent,
    input  logic               i_ram_rd_valid,
    input  logic [STAMP_W-1:0] i_ram_rd_stamp,
    input  logic               i_ram_corrected,
    input  logic               i_ram_bad,

    // Verdict on one entry, two cycles after its read
    output logic             o_check_valid,
    output logic [ENT_W-1:0] o_check_ent,
    output logic             o_check_expired,
    output logic             o_check_corrected,
    output logic             o_check_bad,
    input  logic             i_check_used        // the owner still times this entry
);

  // SWEEP POINTER
  logic [  ENT_W-1:0] sweep_r;
  logic [  ENT_W-1:0] sweep_next;
  logic [STAMP_W-1:0] limit_r;
  logic [  ENT_W-1:0] check_ent_r;

  assign sweep_next = 32'(sweep_r) == NUM_ENT - 1 ? '0 : sweep_r + ENT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (i_rewind) begin
      sweep_r <= check_ent_r;
    end else if (!i_hold) begin
      sweep_r <= sweep_next;
    end
  end

  // Two rounded stamps can make the age one tick long, so one tick is added to the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else begin
      limit_r <= i_limit + STAMP_W'(1);
    end
  end

  // WRITE PORT
  // A stamp takes the write port first, and a repair that loses is found again a pass later
  logic repair;

  assign repair         = o_check_bad && i_check_used && !i_stamp_valid;
  assign o_ram_wr_en    = i_stamp_valid || repair;
  assign o_ram_wr_ent   = i_stamp_valid ? i_stamp_ent : check_ent_r;
  assign o_ram_wr_stamp = i_now;
  assign o_ram_rd_ent   = sweep_r;

  // READ STAGE
  // A word written in the read cycle or the cycle after comes out old, so its verdict is dropped.
  logic [ENT_W-1:0] read_ent_r;
  logic             read_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_hit_r <= 1'b0;
    end else begin
      read_hit_r <= o_ram_wr_en && o_ram_wr_ent == sweep_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_ent_r <= sweep_r;
  end

  // VERDICT STAGE
  logic check_valid_r;
  logic check_expired_r;
  logic check_corrected_r;
  logic check_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r     <= 1'b0;
      check_expired_r   <= 1'b0;
      check_corrected_r <= 1'b0;
      check_bad_r       <= 1'b0;
    end else begin
      check_valid_r     <= i_ram_rd_valid && !read_hit_r && !(o_ram_wr_en && o_ram_wr_ent == read_ent_r);
      check_expired_r <= !i_ram_bad && STAMP_W'(i_now - i_ram_rd_stamp) > limit_r;
      check_corrected_r <= i_ram_corrected;
      check_bad_r <= i_ram_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    check_ent_r <= read_ent_r;
  end

  assign o_check_valid     = check_valid_r;
  assign o_check_ent       = check_ent_r;
  assign o_check_expired   = check_valid_r && check_expired_r;
  assign o_check_corrected = check_valid_r && check_corrected_r;
  assign o_check_bad       = check_valid_r && check_bad_r;

  // ASSERTIONS
  a_sweep_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sweep_r) < NUM_ENT);
  a_verdict_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_check_expired && o_check_bad));
  a_repair_needs_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) repair |-> i_check_used);
  a_rewind_on_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rewind |-> o_check_valid);

endmodule
