// One-read one-write RAM protected by SECDED, with a registered decode stage.
module kh_ram_ecc_1r1w #(
    parameter int DEPTH   = 64,
    parameter int DATA_W  = 64,
    parameter bit OUT_REG = 1'b1  // 0: decode in the cycle after the read, unregistered
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [       DATA_W-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic                     o_rd_valid,
    output logic [       DATA_W-1:0] o_rd_data,
    output logic                     o_err_corrected,
    output logic                     o_err_uncorrectable
);

  localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam int CODE_W = DATA_W + CHECK_W;

  // ENCODE AND STORE
  logic [CODE_W-1:0] wr_code;
  logic [CODE_W-1:0] rd_code;
  logic              wr_en;
  logic              rd_en;

  // Both ports stay idle in reset. The callers drive them from flops that hold
  // power-up values until the first reset edge.
  assign wr_en = i_rst_n && i_wr_en;
  assign rd_en = i_rst_n && i_rd_en;

  kh_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_wr_data),
      .o_code(wr_code)
  );

  kh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(wr_code),
      .i_rd_en  (rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(rd_code)
  );

  // DECODE
  logic [DATA_W-1:0] dec_data;
  logic              dec_corrected;
  logic              dec_uncorrectable;

  kh_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code         (rd_code),
      .o_data         (dec_data),
      .o_corrected    (dec_corrected),
      .o_uncorrectable(dec_uncorrectable)
  );

  // OUTPUT
  logic ram_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_valid_r <= 1'b0;
    end else begin
      ram_valid_r <= i_rd_en;
    end
  end

  if (OUT_REG) begin : g_out_reg
    logic              rd_valid_r;
    logic              corrected_r;
    logic              uncorrectable_r;
    logic [DATA_W-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_valid_r      <= 1'b0;
        corrected_r     <= 1'b0;
        uncorrectable_r <= 1'b0;
      end else begin
        rd_valid_r      <= ram_valid_r;
        corrected_r     <= ram_valid_r && dec_corrected;
        uncorrectable_r <= ram_valid_r && dec_uncorrectable;
      end
    end

    always_ff @(posedge i_clk) begin
      if (ram_valid_r) begin
        rd_data_r <= dec_data;
      end
    end

    assign o_rd_valid = rd_valid_r;
    assign o_rd_data = rd_data_r;
    assign o_err_corrected = corrected_r;
    assign o_err_uncorrectable = uncorrectable_r;
  end else begin : g_out_comb
    assign o_rd_valid = ram_valid_r;
    assign o_rd_data = dec_data;
    assign o_err_corrected = ram_valid_r && dec_corrected;
    assign o_err_uncorrectable = ram_valid_r && dec_uncorrectable;
  end

  // ASSERTIONS
  a_errors_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_err_corrected || o_err_uncorrectable) |-> o_rd_valid);
  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_err_corrected && o_err_uncorrectable));

endmodule
