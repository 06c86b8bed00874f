// One-read one-write RAM with a registered read port.
module kh_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

`ifdef SYNTHESIS
  // Arrays over 2,048 bits go on macros. The flow refuses inferred arrays over
  // 4,096 bits, and from about 2,048 bits a 32x46 tile pair is a third of the
  // area of the same array in flops.
  localparam int MACRO_MIN_BITS = 2048;
  localparam bit TILED = DEPTH * WIDTH > MACRO_MIN_BITS;
`else
  localparam bit TILED = 1'b0;
`endif

  // MACRO CHOICE
  // Candidates are the ASAP7 fakeregfile sizes, with areas in 0.001 um^2 from their LEF.
  localparam int MACRO_COUNT = 3;

  function automatic int macro_depth(int index);
    case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int macro_width(int index);
    case (index)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic longint macro_area(int index);
    case (index)
      0: return 280896;
      1: return 234080;
      default: return 102144;
    endcase
  endfunction

  function automatic int tiles_for(int index);
    int rows = (DEPTH + macro_depth(index) - 1) / macro_depth(index);
    int cols = (WIDTH + macro_width(index) - 1) / macro_width(index);
    return rows * cols;
  endfunction

  // Smallest total area wins, fewer tiles on a tie
  function automatic int best_macro();
    int best = 0;
    for (int index = 1; index < MACRO_COUNT; index++) begin
      longint area = longint'(tiles_for(index)) * macro_area(index);
      longint best_area = longint'(tiles_for(best)) * macro_area(best);
      if (area < best_area || (area == best_area && tiles_for(index) < tiles_for(best))) begin
        best = index;
      end
    end
    return best;
  endfunction

  // STORAGE
  if (TILED) begin : g_tiled
`ifdef SYNTHESIS
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int MACRO = best_macro();
    localparam int TILE_DEPTH = macro_depth(MACRO);
    localparam int TILE_WIDTH = macro_width(MACRO);
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int FULL_ADDR_W = (ADDR_W > TILE_ADDR_W ? ADDR_W : TILE_ADDR_W) + 1;
    localparam int ROW_W = FULL_ADDR_W - TILE_ADDR_W;
    localparam int PAD_W = COLS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] wr_addr_full;
    logic [FULL_ADDR_W-1:0] rd_addr_full;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] rd_row_r;
    logic [      PAD_W-1:0] wr_data_pad;
    logic [      PAD_W-1:0] row_rd_data  [ROWS];

    assign wr_addr_full = FULL_ADDR_W'(i_wr_addr);
    assign rd_addr_full = FULL_ADDR_W'(i_rd_addr);
    assign wr_row = wr_addr_full[FULL_ADDR_W-1:TILE_ADDR_W];
    assign rd_row = rd_addr_full[FULL_ADDR_W-1:TILE_ADDR_W];
    assign wr_data_pad = PAD_W'(i_wr_data);

    // Only the addressed row reads, so the other rows keep their data
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = i_wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = i_rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == 0) begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (MACRO == 1) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // Read mux on the registered row
    // verilator lint_off UNUSEDSIGNAL
    logic [PAD_W-1:0] rd_mux;  // pad columns above WIDTH are never read
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      rd_mux = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (rd_row_r == ROW_W'(row)) begin
          rd_mux = row_rd_data[row];
        end
      end
    end

    assign o_rd_data = rd_mux[WIDTH-1:0];
`endif
  end else begin : g_behav
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

  // ASSERTIONS
  if (DEPTH < 2) begin : g_depth_check
    $error("kh_ram_1r1w: DEPTH must be at least 2");
  end

  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH);
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> 32'(i_rd_addr) < DEPTH);

endmodule
