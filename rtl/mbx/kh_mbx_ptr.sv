// Mailbox ring pointers in SECDED RAMs, with the MBX_HEAD and MBX_TAIL registers.
module kh_mbx_ptr
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter  int unsigned NUM_VI   = LARGE_NUM_VI,
    localparam int unsigned VI_IDX_W = $clog2(NUM_VI)
) (
    input logic i_clk,
    input logic i_rst_n,
    input kh_rb_req_t i_rb_req,
    output kh_rb_rsp_t o_rb_rsp,
    input logic [NUM_VI-1:0] i_enable,
    input logic [NUM_VI-1:0] i_written,  // context line and pointer words whole
    // Pointer words set to zero by a context write
    input logic i_zero_valid,
    input logic [VI_W-1:0] i_zero_vi,
    // Read at the head flit, answered the next cycle
    input logic i_look_valid,
    input logic [VI_W-1:0] i_look_vi,
    output logic [PTR_W-1:0] o_look_head,
    output logic [PTR_W-1:0] o_look_rtail,
    output logic [1:0] o_look_corrected,  // {rtail, head}
    output logic [1:0] o_look_uncorrectable,
    // Writes of this cycle, for packets that have already read their VI
    output kh_mbx_ptr_evt_t o_head_evt,
    output kh_mbx_ptr_evt_t o_rtail_evt,
    // Datapath updates
    input kh_mbx_ptr_evt_t i_reserve,
    input kh_mbx_ptr_evt_t i_rollback,
    input kh_mbx_ptr_evt_t i_publish,
    // Register accesses, one cycle after their read
    output logic [1:0] o_rb_corrected,  // {published tail, head}
    output logic o_rb_uncorrectable,
    output logic [VI_W-1:0] o_rb_vi
);

  // WRITE EVENTS
  // A zeroing context write and a register head write are both two cycles after their request,
  // and the register bus carries one beat per cycle, so they never meet. The datapath yields
  // to a zeroing write on the tails.
  kh_mbx_ptr_evt_t head_wr_r;
  kh_mbx_ptr_evt_t head_evt;
  kh_mbx_ptr_evt_t rtail_evt;
  kh_mbx_ptr_evt_t ptail_evt;
  kh_mbx_ptr_evt_t head_last_r;
  kh_mbx_ptr_evt_t rtail_last_r;
  kh_mbx_ptr_evt_t ptail_last_r;
  kh_mbx_ptr_evt_t zero_evt;

  assign zero_evt = '{valid: i_zero_valid, vi: i_zero_vi, value: '0};

  always_comb begin
    head_evt = head_wr_r;
    if (zero_evt.valid) begin
      head_evt = zero_evt;
    end

    rtail_evt = '0;
    if (zero_evt.valid) begin
      rtail_evt = zero_evt;
    end else if (i_reserve.valid) begin
      rtail_evt = i_reserve;
    end else if (i_rollback.valid) begin
      rtail_evt = i_rollback;
    end

    ptail_evt = i_publish;
    if (zero_evt.valid) begin
      ptail_evt = zero_evt;
    end
  end

  assign o_head_evt  = head_evt;
  assign o_rtail_evt = rtail_evt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_last_r  <= '0;
      rtail_last_r <= '0;
      ptail_last_r <= '0;
    end else begin
      head_last_r  <= head_evt;
      rtail_last_r <= rtail_evt;
      ptail_last_r <= ptail_evt;
    end
  end

  // A read returns the word as it stood before its own cycle's write, so that write is
  // forwarded. Words of a VI never written since reset read as zero.
  function automatic logic [PTR_W-1:0] forward(input kh_mbx_ptr_evt_t last,
                                               input logic [VI_W-1:0] vi, input logic written,
                                               input logic [PTR_W-1:0] ram);
    logic [PTR_W-1:0] value;
    if (last.valid && last.vi == vi) begin
      value = last.value;
    end else begin
      value = written ? ram : '0;
    end
    return value;
  endfunction

  // RAMS
  localparam int unsigned NUM_RAM = 4;
  localparam int unsigned RAM_HEAD_RB = 0;  // head copy read by the register path
  localparam int unsigned RAM_HEAD_LOOK = 1;  // head copy read at the head flit
  localparam int unsigned RAM_RTAIL = 2;
  localparam int unsigned RAM_PTAIL = 3;

  logic                           rb_read;
  logic            [VI_IDX_W-1:0] rb_read_index;
  logic            [VI_IDX_W-1:0] look_index;
  logic            [ NUM_RAM-1:0] rd_en;
  logic            [VI_IDX_W-1:0] rd_index         [NUM_RAM];
  kh_mbx_ptr_evt_t                wr_evt           [NUM_RAM];
  logic            [   PTR_W-1:0] rd_data          [NUM_RAM];
  logic            [ NUM_RAM-1:0] rd_corrected;
  logic            [ NUM_RAM-1:0] rd_uncorrectable;
  // Read valids duplicate the requests kept in the stage registers
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [ NUM_RAM-1:0] rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rb_read = i_rb_req.valid && i_rb_req.region == RB_MBX && 32'(i_rb_req.vi) < NUM_VI;
  assign rb_read_index = VI_IDX_W'(i_rb_req.vi);
  assign look_index = VI_IDX_W'(i_look_vi);

  assign rd_en = {rb_read, i_look_valid, i_look_valid, rb_read};
  assign rd_index[RAM_HEAD_RB] = rb_read_index;
  assign rd_index[RAM_HEAD_LOOK] = look_index;
  assign rd_index[RAM_RTAIL] = look_index;
  assign rd_index[RAM_PTAIL] = rb_read_index;
  assign wr_evt[RAM_HEAD_RB] = head_evt;
  assign wr_evt[RAM_HEAD_LOOK] = head_evt;
  assign wr_evt[RAM_RTAIL] = rtail_evt;
  assign wr_evt[RAM_PTAIL] = ptail_evt;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (PTR_W),
      .OUT_REG(1'b0)
  ) u_head_rb_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_evt[RAM_HEAD_RB].valid),
      .i_wr_addr          (VI_IDX_W'(wr_evt[RAM_HEAD_RB].vi)),
      .i_wr_data          (wr_evt[RAM_HEAD_RB].value),
      .i_rd_en            (rd_en[RAM_HEAD_RB]),
      .i_rd_addr          (rd_index[RAM_HEAD_RB]),
      .o_rd_valid         (rd_valid[RAM_HEAD_RB]),
      .o_rd_data          (rd_data[RAM_HEAD_RB]),
      .o_err_corrected    (rd_corrected[RAM_HEAD_RB]),
      .o_err_uncorrectable(rd_uncorrectable[RAM_HEAD_RB])
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (PTR_W),
      .OUT_REG(1'b0)
  ) u_head_look_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_evt[RAM_HEAD_LOOK].valid),
      .i_wr_addr          (VI_IDX_W'(wr_evt[RAM_HEAD_LOOK].vi)),
      .i_wr_data          (wr_evt[RAM_HEAD_LOOK].value),
      .i_rd_en            (rd_en[RAM_HEAD_LOOK]),
      .i_rd_addr          (rd_index[RAM_HEAD_LOOK]),
      .o_rd_valid         (rd_valid[RAM_HEAD_LOOK]),
      .o_rd_data          (rd_data[RAM_HEAD_LOOK]),
      .o_err_corrected    (rd_corrected[RAM_HEAD_LOOK]),
      .o_err_uncorrectable(rd_uncorrectable[RAM_HEAD_LOOK])
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (PTR_W),
      .OUT_REG(1'b0)
  ) u_rtail_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_evt[RAM_RTAIL].valid),
      .i_wr_addr          (VI_IDX_W'(wr_evt[RAM_RTAIL].vi)),
      .i_wr_data          (wr_evt[RAM_RTAIL].value),
      .i_rd_en            (rd_en[RAM_RTAIL]),
      .i_rd_addr          (rd_index[RAM_RTAIL]),
      .o_rd_valid         (rd_valid[RAM_RTAIL]),
      .o_rd_data          (rd_data[RAM_RTAIL]),
      .o_err_corrected    (rd_corrected[RAM_RTAIL]),
      .o_err_uncorrectable(rd_uncorrectable[RAM_RTAIL])
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (PTR_W),
      .OUT_REG(1'b0)
  ) u_ptail_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_evt[RAM_PTAIL].valid),
      .i_wr_addr          (VI_IDX_W'(wr_evt[RAM_PTAIL].vi)),
      .i_wr_data          (wr_evt[RAM_PTAIL].value),
      .i_rd_en            (rd_en[RAM_PTAIL]),
      .i_rd_addr          (rd_index[RAM_PTAIL]),
      .o_rd_valid         (rd_valid[RAM_PTAIL]),
      .o_rd_data          (rd_data[RAM_PTAIL]),
      .o_err_corrected    (rd_corrected[RAM_PTAIL]),
      .o_err_uncorrectable(rd_uncorrectable[RAM_PTAIL])
  );

  // HEAD FLIT READ
  logic [VI_W-1:0] look_vi_r;
  logic            look_written_r;
  logic [     1:0] look_forwarded;

  always_ff @(posedge i_clk) begin
    if (i_look_valid) begin
      look_vi_r      <= i_look_vi;
      look_written_r <= i_written[look_index];
    end
  end

  assign o_look_head = forward(head_last_r, look_vi_r, look_written_r, rd_data[RAM_HEAD_LOOK]);
  assign o_look_rtail = forward(rtail_last_r, look_vi_r, look_written_r, rd_data[RAM_RTAIL]);
  assign look_forwarded = {
    rtail_last_r.valid && rtail_last_r.vi == look_vi_r,
    head_last_r.valid && head_last_r.vi == look_vi_r
  };
  assign o_look_corrected = {rd_corrected[RAM_RTAIL], rd_corrected[RAM_HEAD_LOOK]} &
      ~look_forwarded & {2{look_written_r}};
  assign o_look_uncorrectable = {rd_uncorrectable[RAM_RTAIL], rd_uncorrectable[RAM_HEAD_LOOK]} &
      ~look_forwarded & {2{look_written_r}};

  // REGISTER PATH
  // Privilege, channel and line are decided by kh_host_if
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rb_req_t rb_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       rb_valid_r;
  logic       rb_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_r       <= '0;
      rb_valid_r <= 1'b0;
    end else begin
      rb_r       <= i_rb_req;
      rb_valid_r <= rb_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_read) begin
      rb_written_r <= i_written[rb_read_index];
    end
  end

  logic [VI_IDX_W-1:0] rb_index;
  logic                rb_enabled;
  logic [   PTR_W-1:0] head_old;
  logic [   PTR_W-1:0] head_new;
  logic [   PTR_W-1:0] ptail_old;
  logic                head_forwarded;
  logic                ptail_forwarded;
  logic [         1:0] rb_corrected;
  logic                rb_bad;
  logic                head_write_ok;

  assign rb_index   = VI_IDX_W'(rb_r.vi);
  assign rb_enabled = i_enable[rb_index];

  // The head write decided in the previous cycle lands in this one, so it is forwarded too
  always_comb begin
    head_forwarded = 1'b1;
    if (head_evt.valid && head_evt.vi == rb_r.vi) begin
      head_old = head_evt.value;
    end else if (head_last_r.valid && head_last_r.vi == rb_r.vi) begin
      head_old = head_last_r.value;
    end else begin
      head_old = rb_written_r ? rd_data[RAM_HEAD_RB] : '0;
      head_forwarded = 1'b0;
    end
  end

  assign ptail_old = forward(ptail_last_r, rb_r.vi, rb_written_r, rd_data[RAM_PTAIL]);
  assign ptail_forwarded = ptail_last_r.valid && ptail_last_r.vi == rb_r.vi;

  // Words of a disabled VI are not trusted and report nothing
  assign rb_corrected = {
    rd_corrected[RAM_PTAIL] && !ptail_forwarded, rd_corrected[RAM_HEAD_RB] && !head_forwarded
  } & {2{rb_valid_r && rb_written_r && rb_enabled}};
  assign rb_bad = rb_valid_r && rb_written_r &&
      ((rd_uncorrectable[RAM_HEAD_RB] && !head_forwarded) ||
       (rd_uncorrectable[RAM_PTAIL] && !ptail_forwarded));

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      head_new[byte_index*8+:8] = rb_r.wstrb[byte_index] ? rb_r.wdata[byte_index*8+:8]
                                                         : head_old[byte_index*8+:8];
    end
  end

  // The new head must lie between the old head and the published tail
  assign head_write_ok = !rb_bad && (head_new - head_old) <= (ptail_old - head_old);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rb_rsp  <= '0;
      head_wr_r <= '0;
    end else begin
      o_rb_rsp  <= '0;
      head_wr_r <= '0;
      if (rb_valid_r) begin
        if (rb_r.write) begin
          o_rb_rsp.err <= !head_write_ok;
          head_wr_r <= '{valid: head_write_ok, vi: rb_r.vi, value: head_new};
        end else if (rb_bad) begin
          o_rb_rsp.err <= 1'b1;
        end else begin
          o_rb_rsp.rdata[31:0]  <= head_old;
          o_rb_rsp.rdata[95:64] <= ptail_old;
        end
      end
    end
  end

  assign o_rb_corrected = rb_corrected;
  assign o_rb_uncorrectable = rb_bad && rb_enabled;
  assign o_rb_vi = rb_r.vi;

  // ASSERTIONS
  a_zero_alone_on_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_valid |-> !head_wr_r.valid);
  a_zero_alone_on_tails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zero_valid |-> !i_reserve.valid && !i_rollback.valid && !i_publish.valid);
  a_one_rtail_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_reserve.valid && i_rollback.valid));

endmodule
