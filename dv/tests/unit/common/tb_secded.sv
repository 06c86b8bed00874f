// Encoder into decoder with a flip mask on the stored code.
module tb_secded #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  logic [        DATA_W-1:0] i_data,
    input  logic [DATA_W+CHECK_W-1:0] i_flip,
    output logic [DATA_W+CHECK_W-1:0] o_code,
    output logic [        DATA_W-1:0] o_data,
    output logic                      o_corrected,
    output logic                      o_uncorrectable
);

  kh_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_data),
      .o_code(o_code)
  );

  kh_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code         (o_code ^ i_flip),
      .o_data         (o_data),
      .o_corrected    (o_corrected),
      .o_uncorrectable(o_uncorrectable)
  );

endmodule
