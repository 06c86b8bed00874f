// Packetizer channel states and ENABLE bits, with one-hot write enables.
module kh_pkt_state
  import kh_pkg::*;
  import kh_pkt_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register bus stage B
    input  logic           [$clog2(NUM_VI*NUM_CHAN)-1:0] i_reg_line,
    output kh_line_state_e                               o_reg_state,
    output logic                                         o_reg_enable,
    input  logic                                         i_launch,
    input  kh_line_state_e                               i_launch_state,
    input  logic                                         i_ctx_write,     // ENABLE byte written
    input  logic                                         i_ctx_enable,
    input  logic                                         i_ctx_rise,

    // Completion
    input  logic           [$clog2(NUM_VI*NUM_CHAN)-1:0] i_done_line,
    output kh_line_state_e                               o_done_state,
    output logic                                         o_done_enable,
    input  logic                                         i_done_apply,
    input  kh_line_state_e                               i_done_state,

    // Engine lookups and backlog launch
    input  logic           [$clog2(NUM_VI*NUM_CHAN)-1:0] i_resend_line,
    output kh_line_state_e                               o_resend_state,
    output logic                                         o_resend_enable,
    input  logic           [$clog2(NUM_VI*NUM_CHAN)-1:0] i_backlog_line,
    output kh_line_state_e                               o_backlog_state,
    output logic                                         o_backlog_enable,
    input  logic                                         i_backlog_launch,

    // Register bus stage C
    input logic [$clog2(NUM_VI*NUM_CHAN)-1:0] i_c_line,
    input logic                               i_c_ecc,   // launch found its command word bad
    input logic                               i_c_queue,

    // Send stage
    input  logic [$clog2(NUM_VI*NUM_CHAN)-1:0] i_send_line,
    output logic                               o_send_enable,
    input  logic                               i_send_ecc,
    input  logic                               i_send_disable,

    // Command word read
    input  logic [$clog2(NUM_VI)-1:0] i_cmd_vi,
    output logic                      o_cmd_enable,

    // Deadline sweep
    input  logic           [$clog2(NUM_VI*NUM_CHAN)-1:0] i_dead_line,
    output kh_line_state_e                               o_dead_state,
    output logic                                         o_dead_enable,
    input  logic                                         i_dead,

    input kh_teardown_t i_teardown
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned NUM_LINE = NUM_VI * NUM_CHAN;
  localparam int unsigned LINE_W = $clog2(NUM_LINE);

  // FLOPS
  kh_line_state_e [NUM_LINE-1:0] state_r;
  kh_line_state_e [NUM_LINE-1:0] state_nxt;
  logic           [  NUM_VI-1:0] enable_r;
  logic           [  NUM_VI-1:0] enable_nxt;

  // VI DECODE
  logic           [  NUM_VI-1:0] reg_vi_hit;
  logic           [  NUM_VI-1:0] done_vi_hit;
  logic           [  NUM_VI-1:0] backlog_vi_hit;
  logic           [  NUM_VI-1:0] c_vi_hit;
  logic           [  NUM_VI-1:0] send_vi_hit;
  logic           [  NUM_VI-1:0] dead_vi_hit;
  logic           [  NUM_VI-1:0] teardown_vi_hit;

  // CHANNEL ENABLES
  logic           [NUM_CHAN-1:0] launch_chan;
  logic           [NUM_CHAN-1:0] done_chan;
  logic           [NUM_CHAN-1:0] backlog_chan;
  logic           [NUM_CHAN-1:0] c_chan;
  logic           [NUM_CHAN-1:0] send_chan;
  logic           [NUM_CHAN-1:0] dead_chan;

  logic                          teardown_hit;
  logic                          teardown_ecc;

  // verilator lint_off UNUSEDSIGNAL
  // The channel bits of the line are not needed for its VI
  function automatic logic [VI_IDX_W-1:0] line_vi(input logic [LINE_W-1:0] line);
    return line[LINE_W-1:CHAN_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [NUM_VI-1:0] decode_vi(input logic [VI_IDX_W-1:0] vi);
    logic [NUM_VI-1:0] hit;
    for (int index = 0; index < NUM_VI; index++) begin
      hit[index] = vi == VI_IDX_W'(index);
    end
    return hit;
  endfunction

  function automatic logic [NUM_CHAN-1:0] decode_chan(input logic valid,
                                                      input logic [CHAN_W-1:0] chan);
    logic [NUM_CHAN-1:0] hit;
    for (int index = 0; index < NUM_CHAN; index++) begin
      hit[index] = valid && chan == CHAN_W'(index);
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // READ PORTS
  assign o_reg_state = state_r[i_reg_line];
  assign o_done_state = state_r[i_done_line];
  assign o_resend_state = state_r[i_resend_line];
  assign o_backlog_state = state_r[i_backlog_line];
  assign o_dead_state = state_r[i_dead_line];

  assign o_reg_enable = enable_r[line_vi(i_reg_line)];
  assign o_done_enable = enable_r[line_vi(i_done_line)];
  assign o_resend_enable = enable_r[line_vi(i_resend_line)];
  assign o_backlog_enable = enable_r[line_vi(i_backlog_line)];
  assign o_send_enable = enable_r[line_vi(i_send_line)];
  assign o_cmd_enable = enable_r[i_cmd_vi];
  assign o_dead_enable = enable_r[line_vi(i_dead_line)];

  // ---------------------------------------------------------------------------
  // WRITE DECODE
  assign reg_vi_hit = decode_vi(line_vi(i_reg_line));
  assign done_vi_hit = decode_vi(line_vi(i_done_line));
  assign backlog_vi_hit = decode_vi(line_vi(i_backlog_line));
  assign c_vi_hit = decode_vi(line_vi(i_c_line));
  assign send_vi_hit = decode_vi(line_vi(i_send_line));
  assign dead_vi_hit = decode_vi(line_vi(i_dead_line));
  assign teardown_vi_hit = decode_vi(VI_IDX_W'(i_teardown.vi));

  assign launch_chan = decode_chan(i_launch, i_reg_line[CHAN_W-1:0]);
  assign done_chan = decode_chan(i_done_apply, i_done_line[CHAN_W-1:0]);
  assign backlog_chan = decode_chan(i_backlog_launch, i_backlog_line[CHAN_W-1:0]);
  assign c_chan = decode_chan(i_c_ecc, i_c_line[CHAN_W-1:0]);
  assign send_chan = decode_chan(i_send_ecc, i_send_line[CHAN_W-1:0]);
  assign dead_chan = decode_chan(i_dead, i_dead_line[CHAN_W-1:0]);

  assign teardown_hit = i_teardown.valid && 32'(i_teardown.vi) < NUM_VI;
  assign teardown_ecc = teardown_hit && i_teardown.ecc;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // Writers in rising priority: completion, launch, backlog launch, ENABLE rising, then the ECC
  // endings of stage C, the send stage, the deadline and a teardown with ecc set, which ends only
  // the ONGOING and QUEUED channels of its VI. The deadline never comes with a completion of
  // its own line.
  always_comb begin
    for (int vi = 0; vi < NUM_VI; vi++) begin
      for (int chan = 0; chan < NUM_CHAN; chan++) begin
        state_nxt[vi*NUM_CHAN+chan] = state_r[vi*NUM_CHAN+chan];
        if (done_vi_hit[vi] && done_chan[chan]) begin
          state_nxt[vi*NUM_CHAN+chan] = i_done_state;
        end
        if (reg_vi_hit[vi] && launch_chan[chan]) begin
          state_nxt[vi*NUM_CHAN+chan] = i_launch_state;
        end
        if (backlog_vi_hit[vi] && backlog_chan[chan]) begin
          state_nxt[vi*NUM_CHAN+chan] = LINE_ONGOING;
        end
        if (reg_vi_hit[vi] && i_ctx_rise) begin
          state_nxt[vi*NUM_CHAN+chan] = LINE_IDLE;
        end
        if ((c_vi_hit[vi] && c_chan[chan]) || (send_vi_hit[vi] && send_chan[chan]) ||
            (dead_vi_hit[vi] && dead_chan[chan]) ||
            (teardown_vi_hit[vi] && teardown_ecc &&
             state_r[vi*NUM_CHAN+chan] inside {LINE_ONGOING, LINE_QUEUED})) begin
          state_nxt[vi*NUM_CHAN+chan] = LINE_ECC;
        end
      end
    end
  end

  // A bad PDID in the send stage and a teardown both stop the VI, and win over a context write
  always_comb begin
    for (int vi = 0; vi < NUM_VI; vi++) begin
      enable_nxt[vi] = enable_r[vi];
      if (reg_vi_hit[vi] && i_ctx_write) begin
        enable_nxt[vi] = i_ctx_enable;
      end
      if ((send_vi_hit[vi] && i_send_disable) || (teardown_vi_hit[vi] && teardown_hit)) begin
        enable_nxt[vi] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int line = 0; line < NUM_LINE; line++) begin
        state_r[line] <= LINE_IDLE;
      end
      enable_r <= '0;
    end else begin
      state_r  <= state_nxt;
      enable_r <= enable_nxt;
    end
  end

  // ASSERTIONS
  a_queued_in_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_c_queue |-> state_r[i_c_line] == LINE_QUEUED);
  a_done_ongoing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_apply |-> o_done_state == LINE_ONGOING && o_done_enable);
  a_backlog_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_backlog_launch |-> o_backlog_state == LINE_QUEUED);
  a_launch_not_ongoing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch |-> !(o_reg_state inside {LINE_ONGOING, LINE_QUEUED}));
  a_dead_ongoing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dead |-> o_dead_state == LINE_ONGOING && o_dead_enable);
  a_dead_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dead && i_done_apply |-> i_dead_line != i_done_line);
  a_rise_from_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_rise |-> i_ctx_write && i_ctx_enable && !o_reg_enable);

endmodule
