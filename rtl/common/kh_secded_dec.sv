// Hsiao SECDED decoder that corrects one bit and flags two.
module kh_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  logic [DATA_W+CHECK_W-1:0] i_code,
    output logic [        DATA_W-1:0] o_data,
    output logic                      o_corrected,
    output logic                      o_uncorrectable
);

  // PARITY MATRIX
  // Must match kh_secded_enc column for column.
  function automatic logic [DATA_W-1:0][CHECK_W-1:0] hsiao_columns();
    logic [DATA_W-1:0][CHECK_W-1:0] columns = '0;
    int count = 0;
    for (int weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int pattern = 0; pattern < (1 << CHECK_W); pattern++) begin
        if ($countones(pattern) == weight && count < DATA_W) begin
          columns[count] = CHECK_W'(pattern);
          count++;
        end
      end
    end
    return columns;
  endfunction

  function automatic logic [CHECK_W-1:0][DATA_W-1:0] check_rows();
    logic [ DATA_W-1:0][CHECK_W-1:0] columns = hsiao_columns();
    logic [CHECK_W-1:0][ DATA_W-1:0] rows;
    for (int check = 0; check < CHECK_W; check++) begin
      for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
        rows[check][bit_index] = columns[bit_index][check];
      end
    end
    return rows;
  endfunction

  localparam logic [DATA_W-1:0][CHECK_W-1:0] COLUMNS = hsiao_columns();
  localparam logic [CHECK_W-1:0][DATA_W-1:0] ROWS = check_rows();

  // SYNDROME
  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [CHECK_W-1:0] syndrome;

  assign data  = i_code[DATA_W-1:0];
  assign check = i_code[DATA_W+:CHECK_W];

  always_comb begin
    for (int index = 0; index < CHECK_W; index++) begin
      syndrome[index] = check[index] ^ (^(data & ROWS[index]));
    end
  end

  // CORRECTION
  logic [DATA_W-1:0] flip;
  logic              check_bit_error;
  logic              single_error;

  always_comb begin
    for (int index = 0; index < DATA_W; index++) begin
      flip[index] = syndrome == COLUMNS[index];
    end
  end

  // Written out because the synthesis front end has no $onehot
  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign single_error = check_bit_error || (|flip);

  assign o_data = data ^ flip;
  assign o_corrected = single_error;
  assign o_uncorrectable = (|syndrome) && !single_error;

  // ASSERTIONS
  if (DATA_W < 4) begin : g_width_check
    $error("kh_secded_dec: DATA_W must be at least 4");
  end

  always_comb begin
    a_one_verdict : assert (!(o_corrected && o_uncorrectable));
  end

endmodule
