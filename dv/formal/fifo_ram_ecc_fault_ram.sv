// Formal stand-in for kh_ram_1r1w that corrupts a read word as its fault field asks.
module kh_ram_1r1w #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 10
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  // Code word bits 2:1 are data bits 2:1, the harness's fault field: 1 flips one bit, 2 flips two
  localparam int FAULT_LSB = 1;

  logic [WIDTH-1:0] mem_r     [DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  logic [WIDTH-1:0] word;
  logic [      1:0] fault;
  logic [WIDTH-1:0] flips;

  // One flip hits the tracked-word mark, and two add the top check bit
  assign word  = mem_r[i_rd_addr];
  assign fault = word[FAULT_LSB+:2];
  assign flips = fault == 2'd1 ? WIDTH'(1) : fault == 2'd2 ? {1'b1, (WIDTH - 2)'(0), 1'b1} : '0;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
    if (i_rd_en) begin
      rd_data_r <= word ^ flips;
    end
  end

  assign o_rd_data = rd_data_r;

endmodule
