// Packetizer command words, one SECDED RAM per channel, with the strobe merge.
module kh_pkt_cmd
  import kh_pkg::*;
  import kh_pkt_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read in register bus stage B or in the engine's read cycle
    input logic                             i_rd_valid,
    input logic [$clog2(NUM_VI)+CHAN_W-1:0] i_rd_line,
    input logic                             i_rd_repair, // zero the word if uncorrectable

    // Word read in the previous cycle
    output kh_cmd_word_t                             o_word,
    output logic         [$clog2(NUM_VI)+CHAN_W-1:0] o_line,
    output logic                                     o_corrected,
    output logic                                     o_uncorrectable,

    // Command write in stage C, merged into the word read in stage B
    input  logic                            i_wr_valid,
    input  logic                            i_wr_launch,
    input  logic                            i_wr_idle,         // count restarts from zero
    input  logic         [    VA_BYTES-1:0] i_wr_va_strb,
    input  logic         [        VA_W-1:0] i_wr_va,
    input  logic         [LAUNCH_BYTES-1:0] i_wr_launch_strb,
    input  logic         [            31:0] i_wr_launch_word,
    output kh_cmd_word_t                    o_merged,

    // ENABLE rising, in stage C
    input logic                      i_clear_valid,
    input logic [$clog2(NUM_VI)-1:0] i_clear_vi
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned LINE_W = VI_IDX_W + CHAN_W;
  localparam int unsigned CMD_W = $bits(kh_cmd_word_t);

  // READ SIDE
  logic                        rd_en        [NUM_CHAN];
  logic                        ram_valid    [NUM_CHAN];
  logic         [   CMD_W-1:0] ram_data     [NUM_CHAN];
  logic                        ram_corrected[NUM_CHAN];
  logic                        ram_bad      [NUM_CHAN];
  logic                        read_r;
  logic                        repair_r;
  logic         [  LINE_W-1:0] rd_line_r;
  logic         [  CHAN_W-1:0] rd_chan;
  logic                        fwd_hit_r;
  logic         [   CMD_W-1:0] fwd_data_r;

  // WRITE SIDE
  logic                        wr_bad;
  logic                        repair;
  logic                        wr_en;
  logic         [  LINE_W-1:0] wr_line;
  logic         [   CMD_W-1:0] wr_data;
  logic                        wr_chan_en   [NUM_CHAN];
  logic         [VI_IDX_W-1:0] wr_vi;
  logic         [VI_IDX_W-1:0] rd_vi;
  kh_cmd_word_t                base;

  // RAMS
  for (genvar chan = 0; chan < NUM_CHAN; chan++) begin : g_chan
    assign rd_en[chan] = i_rd_valid && i_rd_line[CHAN_W-1:0] == CHAN_W'(chan);
    assign wr_chan_en[chan] = wr_en && (i_clear_valid || wr_line[CHAN_W-1:0] == CHAN_W'(chan));

    kh_ram_ecc_1r1w #(
        .DEPTH  (NUM_VI),
        .DATA_W (CMD_W),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_wr_en            (wr_chan_en[chan]),
        .i_wr_addr          (wr_vi),
        .i_wr_data          (wr_data),
        .i_rd_en            (rd_en[chan]),
        .i_rd_addr          (rd_vi),
        .o_rd_valid         (ram_valid[chan]),
        .o_rd_data          (ram_data[chan]),
        .o_err_corrected    (ram_corrected[chan]),
        .o_err_uncorrectable(ram_bad[chan])
    );
  end

  assign rd_vi = i_rd_line[LINE_W-1:CHAN_W];
  assign wr_vi = wr_line[LINE_W-1:CHAN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r    <= 1'b0;
      repair_r  <= 1'b0;
      fwd_hit_r <= 1'b0;
    end else begin
      read_r <= i_rd_valid;
      repair_r <= i_rd_valid && i_rd_repair;
      fwd_hit_r <= wr_en && i_rd_valid && wr_vi == rd_vi &&
          (i_clear_valid || wr_line[CHAN_W-1:0] == i_rd_line[CHAN_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_line_r <= i_rd_line;
    end
    if (wr_en) begin
      fwd_data_r <= wr_data;
    end
  end

  // DECODED WORD
  // The RAM returns the old word when a line is read and written in one cycle, so the write is
  // forwarded and carries no verdict.
  assign rd_chan = rd_line_r[CHAN_W-1:0];
  assign o_word = fwd_hit_r ? fwd_data_r : ram_data[rd_chan];
  assign o_line = rd_line_r;
  assign o_corrected = read_r && !fwd_hit_r && ram_corrected[rd_chan];
  assign o_uncorrectable = read_r && !fwd_hit_r && ram_bad[rd_chan];

  // STROBE MERGE
  always_comb begin
    base = o_word;
    if (i_wr_idle) begin
      base.count = '0;
    end
    o_merged = base;
    for (int byte_index = 0; byte_index < VA_BYTES; byte_index++) begin
      if (i_wr_va_strb[byte_index]) begin
        o_merged.va[byte_index*8+:8] = i_wr_va[byte_index*8+:8];
      end
    end
    for (int byte_index = 0; byte_index < LAUNCH_BYTES; byte_index++) begin
      if (i_wr_launch_strb[byte_index]) begin
        o_merged.launch[byte_index*8+:8] = i_wr_launch_word[byte_index*8+:8];
      end
    end
    o_merged.count = base.count + COUNT_W'(i_wr_launch);
  end

  // WRITE
  // An uncorrectable word is set to zero by a launch or by the engine, which then fail. A write
  // that does not launch is dropped instead, because merging its bytes into zero would leave a
  // good word with a wrong VA for the next launch to send.
  assign wr_bad  = i_wr_valid && o_uncorrectable;
  assign repair  = repair_r && o_uncorrectable;
  assign wr_en   = i_clear_valid || repair || (i_wr_valid && (i_wr_launch || !wr_bad));
  assign wr_line = i_clear_valid ? {i_clear_vi, CHAN_W'(0)} : rd_line_r;
  assign wr_data = i_clear_valid || repair || wr_bad ? '0 : o_merged;

  // ASSERTIONS
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> read_r && !repair_r);
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(i_clear_valid) + 32'(i_wr_valid) + 32'(repair) <= 1);
  a_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> ram_valid[rd_chan]);
  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_corrected && o_uncorrectable));

endmodule
