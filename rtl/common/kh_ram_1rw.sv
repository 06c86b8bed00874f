// Single-port RAM with a registered read.
module kh_ram_1rw #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS
  localparam int MACRO_MIN_BITS = 4096;  // flow limit for inferred arrays
  localparam bit TILED = DEPTH * WIDTH > MACRO_MIN_BITS;
`else
  localparam bit TILED = 1'b0;
`endif

  // MACRO CHOICE
  // Candidates are the ASAP7 fakeram7 sizes, with areas in 0.001 um^2 from their LEF.
  localparam int MACRO_COUNT = 9;

  function automatic int macro_depth(int index);
    case (index)
      0: return 2048;
      1: return 256;
      2: return 64;
      3: return 256;
      4: return 256;
      5: return 128;
      6: return 64;
      7: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int macro_width(int index);
    case (index)
      0: return 39;
      1: return 256;
      2: return 256;
      3: return 34;
      4: return 32;
      5: return 64;
      6: return 28;
      7: return 25;
      default: return 21;
    endcase
  endfunction

  function automatic longint macro_area(int index);
    case (index)
      0: return 3386978;
      1: return 2793000;
      2: return 1556100;
      3: return 375060;
      4: return 351120;
      5: return 361152;
      6: return 87780;
      7: return 78660;
      default: return 61712;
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

    logic [FULL_ADDR_W-1:0] addr_full;
    logic [      ROW_W-1:0] row_sel;
    logic [      ROW_W-1:0] row_sel_r;
    logic [      PAD_W-1:0] wdata_pad;
    logic [      PAD_W-1:0] row_rdata [ROWS];

    assign addr_full = FULL_ADDR_W'(i_addr);
    assign row_sel   = addr_full[FULL_ADDR_W-1:TILE_ADDR_W];
    assign wdata_pad = PAD_W'(i_wdata);

    // Only the addressed row is enabled, so the other rows keep their read data
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_sel_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = i_en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == 0) begin : g_ram2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 1) begin : g_ram256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 2) begin : g_ram64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 3) begin : g_ram256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 4) begin : g_ram256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 5) begin : g_ram128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 6) begin : g_ram64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 7) begin : g_ram64x25
          fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_ram64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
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
        if (row_sel_r == ROW_W'(row)) begin
          rd_mux = row_rdata[row];
        end
      end
    end

    assign o_rdata = rd_mux[WIDTH-1:0];
`endif
  end else begin : g_behav
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // ASSERTIONS
  if (DEPTH < 2) begin : g_depth_check
    $error("kh_ram_1rw: DEPTH must be at least 2");
  end

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);

endmodule
