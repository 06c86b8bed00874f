// RAM-backed FIFO with a two-entry registered output buffer and optional SECDED storage.
module kh_fifo_ram #(
    parameter  int WIDTH  = 512,
    parameter  int DEPTH  = 64,
    parameter  bit ECC    = 1'b0,          // 1: SECDED code words, uncorrectable words dropped
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output logic                       o_corrected,  // a RAM read was corrected
    output logic                       o_lost,       // a RAM read was uncorrectable and dropped
    output logic [         ADDR_W-1:0] o_lost_addr   // RAM slot of the dropped word
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CHECK_W = $clog2(WIDTH + $clog2(WIDTH) + 1) + 1;
  localparam int STORE_W = ECC ? WIDTH + CHECK_W : WIDTH;
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  // STATE
  logic [ ADDR_W-1:0] wr_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;  // entries in the RAM not yet read
  logic [COUNT_W-1:0] count_r;
  logic               full_r;
  logic               inflight_r;  // RAM read issued last cycle
  logic [        1:0] buf_count_r;
  logic [  WIDTH-1:0] head_r;
  logic [  WIDTH-1:0] skid_r;

  logic               push;
  logic               pop;
  logic               bypass;
  logic               ram_push;
  logic               ram_read;
  logic               landed;
  logic [        1:0] buf_after_pop;
  logic [        1:0] arrivals;
  logic [STORE_W-1:0] ram_wr_word;
  logic [STORE_W-1:0] ram_rd_word;
  logic [  WIDTH-1:0] ram_rd_data;
  logic               ram_corrected;
  logic               ram_uncorrectable;
  logic [COUNT_W-1:0] count_nxt;

  assign o_ready = !full_r && i_rst_n;
  assign o_valid = buf_count_r != 2'd0;
  assign o_data = head_r;
  assign o_count = count_r;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign buf_after_pop = buf_count_r - {1'b0, pop};

  // ROUTING
  // A push skips the RAM when the RAM holds nothing older and the buffer has room for it
  // after the read data landing this cycle.
  assign bypass = push && ram_count_r == '0 && (buf_after_pop + {1'b0, inflight_r}) < 2'd2;
  assign ram_push = push && !bypass;
  // The read port stays idle in reset, because the count and pointer flops hold
  // their power-up values until the first reset edge.
  assign ram_read = i_rst_n && ram_count_r != '0 && (buf_after_pop + {1'b0, inflight_r}) < 2'd2;

  // RAM
  // Only written words are read, because the pointers start together at reset.
  kh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(STORE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(ram_wr_word),
      .i_rd_en  (ram_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rd_word)
  );

  if (ECC) begin : g_ecc
    logic              decode_corrected;
    logic              decode_uncorrectable;
    logic [ADDR_W-1:0] rd_addr_r;

    kh_secded_enc #(
        .DATA_W(WIDTH)
    ) u_enc (
        .i_data(i_data),
        .o_code(ram_wr_word)
    );

    kh_secded_dec #(
        .DATA_W(WIDTH)
    ) u_dec (
        .i_code         (ram_rd_word),
        .o_data         (ram_rd_data),
        .o_corrected    (decode_corrected),
        .o_uncorrectable(decode_uncorrectable)
    );

    always_ff @(posedge i_clk) begin
      rd_addr_r <= rd_ptr_r;
    end

    assign ram_corrected = inflight_r && decode_corrected;
    assign ram_uncorrectable = inflight_r && decode_uncorrectable;
    assign o_lost_addr = rd_addr_r;
  end else begin : g_plain
    assign ram_wr_word = i_data;
    assign ram_rd_data = ram_rd_word;
    assign ram_corrected = 1'b0;
    assign ram_uncorrectable = 1'b0;
    assign o_lost_addr = '0;
  end

  assign landed = inflight_r && !ram_uncorrectable;
  assign o_corrected = ram_corrected;
  assign o_lost = ram_uncorrectable;

  // CONTROL
  // A dropped word leaves the count as if it had been popped.
  assign count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop) - COUNT_W'(ram_uncorrectable);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_count_r <= '0;
      count_r     <= '0;
      full_r      <= 1'b0;
      inflight_r  <= 1'b0;
      buf_count_r <= 2'd0;
    end else begin
      if (ram_push) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_r <= (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(ram_push) - COUNT_W'(ram_read);
      count_r     <= count_nxt;
      full_r      <= count_nxt == COUNT_W'(DEPTH);
      inflight_r  <= ram_read;
      buf_count_r <= buf_after_pop + arrivals;
    end
  end

  // OUTPUT BUFFER
  // Read data is older than a bypassed push, so it lands first when both arrive.
  assign arrivals = {1'b0, landed} + {1'b0, bypass};

  always_ff @(posedge i_clk) begin
    if (pop && buf_count_r == 2'd2) begin
      head_r <= skid_r;
    end
    if (buf_after_pop == 2'd0) begin
      if (landed) begin
        head_r <= ram_rd_data;
      end else if (bypass) begin
        head_r <= i_data;
      end
      if (landed && bypass) begin
        skid_r <= i_data;
      end
    end
    if (buf_after_pop == 2'd1) begin
      if (landed) begin
        skid_r <= ram_rd_data;
      end else if (bypass) begin
        skid_r <= i_data;
      end
    end
  end

  // ASSERTIONS
  if (DEPTH < 2) begin : g_depth_check
    $error("kh_fifo_ram: DEPTH must be at least 2");
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == ram_count_r + COUNT_W'(inflight_r) + COUNT_W'(buf_count_r));
  a_valid_when_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> count_r != '0);
  a_refill_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r != '0 && !o_valid |-> inflight_r);
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buf_count_r + {1'b0, inflight_r} <= 2'd2);
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full_r);
  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);
  a_lost_only_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost |-> inflight_r);
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  if (!ECC) begin : g_plain_checks
    a_valid_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0));
    a_no_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_corrected && !o_lost);
  end

endmodule
