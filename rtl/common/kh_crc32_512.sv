// CRC-32 (IEEE, reflected, as zlib) over packets of whole 64-byte beats.
module kh_crc32_512 (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  logic         i_sop,
    input  logic         i_eop,
    input  logic [511:0] i_data,
    output logic         o_valid,
    output logic [ 31:0] o_crc
);

  localparam int DATA_W = 512;
  localparam int CRC_W = 32;
  localparam int LATENCY = 2;  // cycles from the eop beat to o_valid
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = 32'hFFFF_FFFF;

  // MATRICES
  // One reflected CRC step on a zero input bit.
  function automatic logic [CRC_W-1:0] shift_zero(logic [CRC_W-1:0] state);
    return state[0] ? (state >> 1) ^ POLY : state >> 1;
  endfunction

  // Data bit i of a beat reaches the end as POLY shifted through the 511 - i bits after it.
  function automatic logic [CRC_W-1:0][DATA_W-1:0] data_rows();
    logic [CRC_W-1:0][DATA_W-1:0] rows;
    logic [CRC_W-1:0] column = POLY;
    for (int bit_index = DATA_W - 1; bit_index >= 0; bit_index--) begin
      for (int row = 0; row < CRC_W; row++) begin
        rows[row][bit_index] = column[row];
      end
      column = shift_zero(column);
    end
    return rows;
  endfunction

  // State bit j after a whole beat of zero bits
  function automatic logic [CRC_W-1:0][CRC_W-1:0] state_rows();
    logic [CRC_W-1:0][CRC_W-1:0] rows;
    for (int col = 0; col < CRC_W; col++) begin
      logic [CRC_W-1:0] column = CRC_W'(1) << col;
      for (int step = 0; step < DATA_W; step++) begin
        column = shift_zero(column);
      end
      for (int row = 0; row < CRC_W; row++) begin
        rows[row][col] = column[row];
      end
    end
    return rows;
  endfunction

  function automatic logic [CRC_W-1:0] state_advance(logic [CRC_W-1:0][CRC_W-1:0] rows,
                                                     logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] result;
    for (int row = 0; row < CRC_W; row++) begin
      result[row] = ^(state & rows[row]);
    end
    return result;
  endfunction

  localparam logic [CRC_W-1:0][DATA_W-1:0] DATA_ROWS = data_rows();
  localparam logic [CRC_W-1:0][CRC_W-1:0] STATE_ROWS = state_rows();
  localparam logic [CRC_W-1:0] INIT_ADVANCED = state_advance(STATE_ROWS, INIT);

  // STAGE 1: DATA CONTRIBUTION
  logic [CRC_W-1:0] data_term;
  logic [CRC_W-1:0] data_term_r;
  logic             valid_r;
  logic             sop_r;
  logic             eop_r;

  always_comb begin
    for (int row = 0; row < CRC_W; row++) begin
      data_term[row] = ^(i_data & DATA_ROWS[row]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      sop_r   <= 1'b0;
      eop_r   <= 1'b0;
    end else begin
      valid_r <= i_valid;
      sop_r   <= i_valid && i_sop;
      eop_r   <= i_valid && i_eop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_term_r <= data_term;
    end
  end

  // STAGE 2: STATE UPDATE
  logic [CRC_W-1:0] state_r;
  logic [CRC_W-1:0] state_nxt;
  logic             done_r;

  assign state_nxt = (sop_r ? INIT_ADVANCED : state_advance(STATE_ROWS, state_r)) ^ data_term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INIT;
      done_r  <= 1'b0;
    end else begin
      if (valid_r) begin
        state_r <= state_nxt;
      end
      done_r <= eop_r;
    end
  end

  assign o_valid = done_r;
  assign o_crc   = ~state_r;

  // ASSERTIONS
  logic in_packet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
    end else if (i_valid) begin
      in_packet_r <= !i_eop;
    end
  end

  a_sop_starts_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && in_packet_r |-> !i_sop);
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_eop |-> ##LATENCY o_valid);
  a_first_beat_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !in_packet_r |-> i_sop);

endmodule
