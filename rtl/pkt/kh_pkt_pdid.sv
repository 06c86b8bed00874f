// Packetizer copy of each VI's PDID, in a SECDED RAM with a written-since-reset vector.
module kh_pkt_pdid
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input logic i_clk,
    input logic i_rst_n,

    // Context line write, in register bus stage B
    input  logic                      i_ctx_valid,
    input  logic [$clog2(NUM_VI)-1:0] i_ctx_vi,
    input  logic [               1:0] i_ctx_strb,
    input  logic [        PDID_W-1:0] i_ctx_pdid,
    output logic                      o_ctx_read,   // the write needs the read port this cycle

    // Read for a launch or a resend
    input logic                      i_rd_valid,
    input logic [$clog2(NUM_VI)-1:0] i_rd_vi,

    // Word read in the previous cycle
    output logic [        PDID_W-1:0] o_pdid,
    output logic [$clog2(NUM_VI)-1:0] o_vi,
    output logic                      o_merge,         // the read belonged to a context write
    output logic                      o_corrected,
    output logic                      o_uncorrectable
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);

  // STATE
  logic                written_r         [NUM_VI];
  logic                merge_r;
  logic                wr_pend_r;
  logic [VI_IDX_W-1:0] wr_vi_r;
  logic [         1:0] wr_strb_r;
  logic [  PDID_W-1:0] wr_pdid_r;
  logic [VI_IDX_W-1:0] rd_vi_r;
  logic                rd_written_r;
  logic                fwd_hit_r;
  logic [  PDID_W-1:0] fwd_data_r;

  logic                rd_en;
  logic [VI_IDX_W-1:0] rd_addr;
  logic                ram_valid;
  logic [  PDID_W-1:0] ram_data;
  logic                ram_corrected;
  logic                ram_uncorrectable;
  logic                checked;
  logic [  PDID_W-1:0] word;
  logic [  PDID_W-1:0] merged;
  logic                wr_en;

  // READ PORT
  // Only a write of one PDID byte needs the old word. A whole-word write goes out without it.
  assign o_ctx_read = i_ctx_valid && (i_ctx_strb[0] != i_ctx_strb[1]);
  assign rd_en = o_ctx_read || i_rd_valid;
  assign rd_addr = o_ctx_read ? i_ctx_vi : i_rd_vi;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (PDID_W),
      .OUT_REG(1'b0)
  ) u_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_en),
      .i_wr_addr          (wr_vi_r),
      .i_wr_data          (merged),
      .i_rd_en            (rd_en),
      .i_rd_addr          (rd_addr),
      .o_rd_valid         (ram_valid),
      .o_rd_data          (ram_data),
      .o_err_corrected    (ram_corrected),
      .o_err_uncorrectable(ram_uncorrectable)
  );

  // The RAM returns the old word when a VI is read and written in one cycle, so forward the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_r   <= 1'b0;
      wr_pend_r <= 1'b0;
      fwd_hit_r <= 1'b0;
    end else begin
      merge_r   <= o_ctx_read;
      wr_pend_r <= i_ctx_valid && |i_ctx_strb;
      fwd_hit_r <= wr_en && rd_en && wr_vi_r == rd_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctx_valid) begin
      wr_vi_r   <= i_ctx_vi;
      wr_strb_r <= i_ctx_strb;
      wr_pdid_r <= i_ctx_pdid;
    end
    if (rd_en) begin
      rd_vi_r      <= rd_addr;
      rd_written_r <= written_r[rd_addr];
    end
    if (wr_en) begin
      fwd_data_r <= merged;
    end
  end

  // DECODED WORD
  // A word never written since reset reads as zero and its verdict is ignored.
  assign checked = ram_valid && !fwd_hit_r && rd_written_r;
  assign word = fwd_hit_r ? fwd_data_r : (rd_written_r ? ram_data : '0);

  assign o_pdid = word;
  assign o_vi = rd_vi_r;
  assign o_merge = merge_r;
  assign o_corrected = checked && ram_corrected;
  assign o_uncorrectable = checked && ram_uncorrectable;

  // MERGE AND WRITE
  // A byte write onto an uncorrectable word is dropped, so the word stays poisoned and the next
  // launch of the VI finds it rather than sending a PDID with one wrong byte.
  always_comb begin
    merged = word;
    if (wr_strb_r[0]) begin
      merged[7:0] = wr_pdid_r[7:0];
    end
    if (wr_strb_r[1]) begin
      merged[15:8] = wr_pdid_r[15:8];
    end
  end

  assign wr_en = wr_pend_r && !(merge_r && o_uncorrectable);

  // WRITTEN SINCE RESET
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int vi = 0; vi < NUM_VI; vi++) begin
        written_r[vi] <= 1'b0;
      end
    end else if (wr_en) begin
      written_r[wr_vi_r] <= 1'b1;
    end
  end

  // ASSERTIONS
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ctx_read && i_rd_valid));
  a_merge_has_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_r |-> ram_valid);
  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_corrected && o_uncorrectable));

endmodule
