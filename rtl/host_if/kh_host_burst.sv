// Host burst queue and per-beat line address generator for one AXI direction.
module kh_host_burst
  import kh_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADDRESS CHANNEL
    input  logic                   i_ax_valid,
    output logic                   o_ax_ready,
    input  logic [  HOST_ID_W-1:0] i_ax_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [HOST_ADDR_W-1:0] i_ax_addr,   // bits above the window are ignored
    input  logic [            7:0] i_ax_len,
    input  logic [            2:0] i_ax_size,
    input  logic [            1:0] i_ax_burst,
    input  logic [            2:0] i_ax_prot,   // only the privileged bit is used
    /* verilator lint_on UNUSEDSIGNAL */

    // BURST START
    input  logic i_load_allow,
    output logic o_load,

    // BEATS
    output logic                 o_beat_valid,
    output logic [ WINDOW_W-1:0] o_beat_addr,
    output logic [HOST_ID_W-1:0] o_beat_id,
    output logic                 o_beat_priv,
    output logic                 o_beat_last,
    input  logic                 i_beat_take
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned WRAP_W = 12;  // 16 beats of up to 128 bytes

  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    logic [WINDOW_W-1:0]  addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 priv;
  } burst_t;

  burst_t                             queue_in;
  burst_t                             queue_out;
  logic                               queue_valid;
  logic                               queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;  // occupancy is not needed here
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               active_r;
  logic   [             WINDOW_W-1:0] addr_r;
  logic   [                      2:0] size_r;
  logic   [                      1:0] burst_r;
  logic   [               WRAP_W-1:0] wrap_mask_r;
  logic   [                      7:0] remain_r;  // beats after the current one
  logic   [            HOST_ID_W-1:0] id_r;
  logic                               priv_r;

  logic                               finishing;
  logic   [                      7:0] size_bytes;
  logic   [             WINDOW_W-1:0] size_mask;
  logic   [             WINDOW_W-1:0] aligned;
  logic   [             WINDOW_W-1:0] incremented;
  logic   [             WINDOW_W-1:0] wrap_mask;
  logic   [             WINDOW_W-1:0] addr_nxt;

  // QUEUE
  assign queue_in = '{
          id: i_ax_id,
          addr: i_ax_addr[WINDOW_W-1:0],
          len: i_ax_len,
          size: i_ax_size,
          burst: i_ax_burst,
          priv: i_ax_prot[0]
      };

  kh_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ax_valid),
      .o_ready(o_ax_ready),
      .i_data (queue_in),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_out),
      .o_count(queue_count)
  );

  assign finishing = i_beat_take && remain_r == '0;
  assign queue_pop = queue_valid && i_load_allow && (!active_r || finishing);
  assign o_load = queue_pop;

  // NEXT BEAT ADDRESS
  assign size_bytes = 8'd1 << size_r;
  assign size_mask = {{(WINDOW_W - 8) {1'b0}}, size_bytes - 8'd1};
  assign aligned = addr_r & ~size_mask;
  assign incremented = aligned + size_mask + 1'b1;
  assign wrap_mask = WINDOW_W'(wrap_mask_r);

  always_comb begin
    case (burst_r)
      BURST_FIXED: addr_nxt = addr_r;
      BURST_WRAP: addr_nxt = (addr_r & ~wrap_mask) | (incremented & wrap_mask);
      default: addr_nxt = incremented;
    endcase
  end

  // ACTIVE BURST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      remain_r <= '0;
    end else if (queue_pop) begin
      active_r <= 1'b1;
      remain_r <= queue_out.len;
    end else if (finishing) begin
      active_r <= 1'b0;
    end else if (i_beat_take) begin
      remain_r <= remain_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      addr_r      <= queue_out.addr;
      size_r      <= queue_out.size;
      burst_r     <= queue_out.burst;
      wrap_mask_r <= WRAP_W'(({4'd0, queue_out.len} + 12'd1) << queue_out.size) - 1'b1;
      id_r        <= queue_out.id;
      priv_r      <= queue_out.priv;
    end else if (i_beat_take) begin
      addr_r <= addr_nxt;
    end
  end

  assign o_beat_valid = active_r;
  assign o_beat_addr = addr_r;
  assign o_beat_id = id_r;
  assign o_beat_priv = priv_r;
  assign o_beat_last = remain_r == '0;

  // ASSERTIONS
  a_take_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_take |-> active_r);

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_take |=> o_beat_valid && $stable(
      o_beat_addr
  ) && $stable(
      o_beat_id
  ));

endmodule
