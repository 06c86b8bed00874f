// Tracking and message record RAMs of the reliability tracker.
module kh_rel_store
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    parameter int NUM_REC = LARGE_NUM_MSG + LARGE_NUM_SERVED,
    localparam int IDX_W = $clog2(NUM_TRACK),
    localparam int REC_W = $clog2(NUM_REC)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writers
    input logic                        i_alloc,
    input logic           [ IDX_W-1:0] i_alloc_idx,
    input kh_rel_static_t              i_alloc_static,
    input kh_rel_owner_t               i_alloc_owner,
    input logic                        i_dyn_we,
    input logic           [ IDX_W-1:0] i_dyn_idx,
    input kh_rel_dyn_t                 i_dyn,
    input logic                        i_depart_we,
    input logic           [ IDX_W-1:0] i_depart_idx,
    input logic           [TIME_W-1:0] i_depart_time,
    input logic                        i_path_we,
    input logic           [ IDX_W-1:0] i_path_idx,
    input logic           [PATH_W-1:0] i_path,
    input logic                        i_msg_we,
    input logic           [ REC_W-1:0] i_msg_idx,
    input kh_rel_msg_t                 i_msg,

    // Reads at issue, data in stage 1
    input  logic                         i_rd_entry,
    input  logic            [ IDX_W-1:0] i_rd_idx,
    input  logic                         i_rd_msg,
    input  logic            [ REC_W-1:0] i_rd_rec,
    output kh_rel_static_t               o_static,
    output logic                         o_static_corrected,
    output logic                         o_static_uncorrectable,
    output kh_rel_owner_t                o_owner,
    output logic                         o_owner_corrected,
    output logic                         o_owner_uncorrectable,
    output kh_rel_dyn_t                  o_dyn,
    output logic                         o_dyn_corrected,
    output logic                         o_dyn_uncorrectable,
    output logic            [TIME_W-1:0] o_depart,
    output logic                         o_depart_corrected,
    output logic                         o_depart_uncorrectable,
    output logic            [PATH_W-1:0] o_path,
    output logic                         o_path_corrected,
    output logic                         o_path_uncorrectable,
    output kh_rel_msg_t                  o_msg,
    output logic                         o_msg_corrected,
    output logic                         o_msg_uncorrectable,
    output kh_rel_msg_tag_t              o_msg_tag,
    output logic                         o_msg_tag_corrected,
    output logic                         o_msg_tag_uncorrectable
);

  localparam int STATIC_W = $bits(kh_rel_static_t);
  localparam int OWNER_W = $bits(kh_rel_owner_t);
  localparam int DYN_W = $bits(kh_rel_dyn_t);
  localparam int MSG_REC_W = $bits(kh_rel_msg_t);
  localparam int MSG_TAG_W = $bits(kh_rel_msg_tag_t);

  kh_rel_msg_tag_t msg_tag_wr;

  assign msg_tag_wr = '{gen: i_msg.gen, done: i_msg.done, stop_sent: i_msg.stop_sent};

  /* verilator lint_off UNUSEDSIGNAL */
  logic [6:0] rd_valid;  // the pipeline stages carry their own valid
  /* verilator lint_on UNUSEDSIGNAL */

  // TRACKING WORDS
  // Every read is of an allocated entry or is ignored, so no word needs a reset.
  logic [STATIC_W-1:0] static_bits;
  logic [ OWNER_W-1:0] owner_bits;
  logic [   DYN_W-1:0] dyn_bits;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_TRACK),
      .DATA_W (STATIC_W),
      .OUT_REG(1'b0)
  ) u_static_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (i_alloc),
      .i_wr_addr          (i_alloc_idx),
      .i_wr_data          (i_alloc_static),
      .i_rd_en            (i_rd_entry),
      .i_rd_addr          (i_rd_idx),
      .o_rd_valid         (rd_valid[0]),
      .o_rd_data          (static_bits),
      .o_err_corrected    (o_static_corrected),
      .o_err_uncorrectable(o_static_uncorrectable)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_TRACK),
      .DATA_W (OWNER_W),
      .OUT_REG(1'b0)
  ) u_owner_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (i_alloc),
      .i_wr_addr          (i_alloc_idx),
      .i_wr_data          (i_alloc_owner),
      .i_rd_en            (i_rd_entry),
      .i_rd_addr          (i_rd_idx),
      .o_rd_valid         (rd_valid[1]),
      .o_rd_data          (owner_bits),
      .o_err_corrected    (o_owner_corrected),
      .o_err_uncorrectable(o_owner_uncorrectable)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_TRACK),
      .DATA_W (DYN_W),
      .OUT_REG(1'b0)
  ) u_dyn_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (i_dyn_we),
      .i_wr_addr          (i_dyn_idx),
      .i_wr_data          (i_dyn),
      .i_rd_en            (i_rd_entry),
      .i_rd_addr          (i_rd_idx),
      .o_rd_valid         (rd_valid[2]),
      .o_rd_data          (dyn_bits),
      .o_err_corrected    (o_dyn_corrected),
      .o_err_uncorrectable(o_dyn_uncorrectable)
  );

  assign o_static = kh_rel_static_t'(static_bits);
  assign o_owner  = kh_rel_owner_t'(owner_bits);
  assign o_dyn    = kh_rel_dyn_t'(dyn_bits);

  // DEPARTURE AND PATH
  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_TRACK),
      .DATA_W (TIME_W),
      .OUT_REG(1'b0)
  ) u_depart_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (i_depart_we),
      .i_wr_addr          (i_depart_idx),
      .i_wr_data          (i_depart_time),
      .i_rd_en            (i_rd_entry),
      .i_rd_addr          (i_rd_idx),
      .o_rd_valid         (rd_valid[5]),
      .o_rd_data          (o_depart),
      .o_err_corrected    (o_depart_corrected),
      .o_err_uncorrectable(o_depart_uncorrectable)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_TRACK),
      .DATA_W (PATH_W),
      .OUT_REG(1'b0)
  ) u_path_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (i_path_we),
      .i_wr_addr          (i_path_idx),
      .i_wr_data          (i_path),
      .i_rd_en            (i_rd_entry),
      .i_rd_addr          (i_rd_idx),
      .o_rd_valid         (rd_valid[6]),
      .o_rd_data          (o_path),
      .o_err_corrected    (o_path_corrected),
      .o_err_uncorrectable(o_path_uncorrectable)
  );

  // MESSAGE RECORDS
  // The generation copy names the message when the record itself cannot be read.
  logic [MSG_REC_W-1:0] msg_bits;
  logic [MSG_TAG_W-1:0] msg_tag_bits;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_REC),
      .DATA_W (MSG_REC_W),
      .OUT_REG(1'b0)
  ) u_msg_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (i_msg_we),
      .i_wr_addr          (i_msg_idx),
      .i_wr_data          (i_msg),
      .i_rd_en            (i_rd_msg),
      .i_rd_addr          (i_rd_rec),
      .o_rd_valid         (rd_valid[3]),
      .o_rd_data          (msg_bits),
      .o_err_corrected    (o_msg_corrected),
      .o_err_uncorrectable(o_msg_uncorrectable)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_REC),
      .DATA_W (MSG_TAG_W),
      .OUT_REG(1'b0)
  ) u_msg_tag_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (i_msg_we),
      .i_wr_addr          (i_msg_idx),
      .i_wr_data          (msg_tag_wr),
      .i_rd_en            (i_rd_msg),
      .i_rd_addr          (i_rd_rec),
      .o_rd_valid         (rd_valid[4]),
      .o_rd_data          (msg_tag_bits),
      .o_err_corrected    (o_msg_tag_corrected),
      .o_err_uncorrectable(o_msg_tag_uncorrectable)
  );

  assign o_msg     = kh_rel_msg_t'(msg_bits);
  assign o_msg_tag = kh_rel_msg_tag_t'(msg_tag_bits);

  // ASSERTIONS
  a_alloc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> 32'(i_alloc_idx) < NUM_TRACK);
  a_msg_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_we |-> 32'(i_msg_idx) < NUM_REC);
  a_dyn_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dyn_we |-> 32'(i_dyn_idx) < NUM_TRACK);

endmodule
