// Hsiao SECDED encoder.
module kh_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  logic [        DATA_W-1:0] i_data,
    output logic [DATA_W+CHECK_W-1:0] o_code
);

  // PARITY MATRIX
  // Data column i is the i-th odd-weight pattern of weight 3 or more, lightest first.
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

  localparam logic [CHECK_W-1:0][DATA_W-1:0] ROWS = check_rows();

  // CHECK BITS
  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int index = 0; index < CHECK_W; index++) begin
      check[index] = ^(i_data & ROWS[index]);
    end
  end

  assign o_code = {check, i_data};

  // ASSERTIONS
  if (DATA_W < 4) begin : g_width_check
    $error("kh_secded_enc: DATA_W must be at least 4");
  end

endmodule
