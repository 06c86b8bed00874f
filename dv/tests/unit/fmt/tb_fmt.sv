// Testbench top for kh_fmt: flat RX ports, a path picker and a cycle counter.
module tb_fmt
  import kh_pkg::*;
#(
    parameter int NUM_VI   = SMALL_NUM_VI,
    parameter int NUM_PATH = SMALL_NUM_PATH
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  kh_cfg_t                        i_cfg,
    output logic          [    TIME_W-1:0] o_time,
    output kh_ctr_vec_t                    o_ctr,
    output logic                           o_log_valid,
    input  logic                           i_log_ready,
    output kh_log_rec_t                    o_log,
    output logic                           o_log_lost,
    input  logic                           i_pkt_desc_valid,
    output logic                           o_pkt_desc_ready,
    input  kh_tx_desc_t                    i_pkt_desc,
    input  logic                           i_pkt_data_valid,
    output logic                           o_pkt_data_ready,
    input  kh_beat_t                       i_pkt_data,
    input  logic                           i_tx_claim_valid,
    input  logic                           i_tx_claim_vc,
    input  logic          [FLIT_CNT_W-1:0] i_tx_claim_flits,
    output logic          [    NUM_VC-1:0] o_tx_room,
    input  logic                           i_tx_desc_valid,
    output logic                           o_tx_desc_ready,
    input  kh_tx_desc_t                    i_tx_desc,
    input  logic                           i_tx_data_valid,
    output logic                           o_tx_data_ready,
    input  kh_beat_t                       i_tx_data,
    input  logic                           i_ans_rx_valid,
    output logic                           o_ans_rx_ready,
    input  kh_answer_t                     i_ans_rx,
    input  logic                           i_ans_mbx_valid,
    output logic                           o_ans_mbx_ready,
    input  kh_answer_t                     i_ans_mbx,
    output logic                           o_launch_valid,
    output kh_launch_t                     o_launch,
    output logic                           o_rel_ans_valid,
    output kh_answer_rx_t                  o_rel_ans,
    output logic                           o_path_req,
    output logic          [    PATH_W-1:0] o_path_id,
    output logic                           o_ans_valid,
    input  logic                           i_ans_ready,
    output kh_flit_t                       o_ans_flit,
    output kh_tx_side_t                    o_ans_side,
    output logic                           o_vc0_valid,
    input  logic                           i_vc0_ready,
    output kh_flit_t                       o_vc0_flit,
    output kh_tx_side_t                    o_vc0_side,
    output logic                           o_vc1_valid,
    input  logic                           i_vc1_ready,
    output kh_flit_t                       o_vc1_flit,
    output kh_tx_side_t                    o_vc1_side,
    input  logic          [    NUM_VC-1:0] i_rx_valid,
    output logic          [    NUM_VC-1:0] o_rx_ready,
    input  kh_rx_flit_t                    i_rx_flit0,
    input  kh_rx_flit_t                    i_rx_flit1,
    input  logic          [    TIME_W-1:0] i_rx_arrival0,
    input  logic          [    TIME_W-1:0] i_rx_arrival1,
    input  logic                           i_rx_answer_valid,
    output logic                           o_rx_answer_ready,
    input  kh_rx_flit_t                    i_rx_flit2,
    output logic                           o_rx0_valid,
    input  logic                           i_rx0_ready,
    output kh_rx_flit_t                    o_rx0_flit,
    output logic          [    TIME_W-1:0] o_rx0_arrival,
    output logic                           o_rx0_verdict_valid,
    output logic                           o_rx0_verdict_ok,
    output logic                           o_rx1_valid,
    input  logic                           i_rx1_ready,
    output kh_rx_flit_t                    o_rx1_flit,
    output logic          [    TIME_W-1:0] o_rx1_arrival,
    output logic                           o_rx1_verdict_valid,
    output logic                           o_rx1_verdict_ok,
    output logic                           o_mbx_valid,
    input  logic                           i_mbx_ready,
    output kh_rx_flit_t                    o_mbx_flit,
    output logic          [    TIME_W-1:0] o_mbx_arrival,
    output logic                           o_mbx_verdict_valid,
    output logic                           o_mbx_verdict_ok
);

  // PATH PICKER
  // Round robin over NUM_PATH, skipping the avoided path.
  logic              path_avoid_valid;
  logic [PATH_W-1:0] path_avoid;
  logic [PATH_W-1:0] path_r;
  logic [PATH_W-1:0] path_next;

  function automatic logic [PATH_W-1:0] step(logic [PATH_W-1:0] path);
    return (32'(path) == NUM_PATH - 1) ? '0 : path + 1'b1;
  endfunction

  assign o_path_id = (path_avoid_valid && path_r == path_avoid) ? step(path_r) : path_r;
  assign path_next = step(o_path_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_r <= '0;
      o_time <= '0;
    end else begin
      if (o_path_req) begin
        path_r <= path_next;
      end
      o_time <= o_time + 1'b1;
    end
  end

  kh_rx_flit_t              rx_flit   [NUM_VC];
  logic        [TIME_W-1:0] rx_arrival[NUM_VC];

  assign rx_flit[0] = i_rx_flit0;
  assign rx_flit[1] = i_rx_flit1;
  assign rx_arrival[0] = i_rx_arrival0;
  assign rx_arrival[1] = i_rx_arrival1;

  kh_fmt #(
      .NUM_VI  (NUM_VI),
      .NUM_PATH(NUM_PATH)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_time             (o_time),
      .o_ctr              (o_ctr),
      .o_log_valid        (o_log_valid),
      .i_log_ready        (i_log_ready),
      .o_log              (o_log),
      .o_log_lost         (o_log_lost),
      .i_pkt_desc_valid   (i_pkt_desc_valid),
      .o_pkt_desc_ready   (o_pkt_desc_ready),
      .i_pkt_desc         (i_pkt_desc),
      .i_pkt_data_valid   (i_pkt_data_valid),
      .o_pkt_data_ready   (o_pkt_data_ready),
      .i_pkt_data         (i_pkt_data),
      .i_tx_claim_valid   (i_tx_claim_valid),
      .i_tx_claim_vc      (i_tx_claim_vc),
      .i_tx_claim_flits   (i_tx_claim_flits),
      .o_tx_room          (o_tx_room),
      .i_tx_desc_valid    (i_tx_desc_valid),
      .o_tx_desc_ready    (o_tx_desc_ready),
      .i_tx_desc          (i_tx_desc),
      .i_tx_data_valid    (i_tx_data_valid),
      .o_tx_data_ready    (o_tx_data_ready),
      .i_tx_data          (i_tx_data),
      .i_ans_rx_valid     (i_ans_rx_valid),
      .o_ans_rx_ready     (o_ans_rx_ready),
      .i_ans_rx           (i_ans_rx),
      .i_ans_mbx_valid    (i_ans_mbx_valid),
      .o_ans_mbx_ready    (o_ans_mbx_ready),
      .i_ans_mbx          (i_ans_mbx),
      .o_launch_valid     (o_launch_valid),
      .o_launch           (o_launch),
      .o_rel_ans_valid    (o_rel_ans_valid),
      .o_rel_ans          (o_rel_ans),
      .o_path_req         (o_path_req),
      .o_path_avoid_valid (path_avoid_valid),
      .o_path_avoid       (path_avoid),
      .i_path_id          (o_path_id),
      .o_ans_valid        (o_ans_valid),
      .i_ans_ready        (i_ans_ready),
      .o_ans_flit         (o_ans_flit),
      .o_ans_side         (o_ans_side),
      .o_vc0_valid        (o_vc0_valid),
      .i_vc0_ready        (i_vc0_ready),
      .o_vc0_flit         (o_vc0_flit),
      .o_vc0_side         (o_vc0_side),
      .o_vc1_valid        (o_vc1_valid),
      .i_vc1_ready        (i_vc1_ready),
      .o_vc1_flit         (o_vc1_flit),
      .o_vc1_side         (o_vc1_side),
      .i_rx_valid         (i_rx_valid),
      .o_rx_ready         (o_rx_ready),
      .i_rx_flit          (rx_flit),
      .i_rx_arrival       (rx_arrival),
      .i_rx_answer_valid  (i_rx_answer_valid),
      .o_rx_answer_ready  (o_rx_answer_ready),
      .i_rx_answer_flit   (i_rx_flit2),
      .o_rx0_valid        (o_rx0_valid),
      .i_rx0_ready        (i_rx0_ready),
      .o_rx0_flit         (o_rx0_flit),
      .o_rx0_arrival      (o_rx0_arrival),
      .o_rx0_verdict_valid(o_rx0_verdict_valid),
      .o_rx0_verdict_ok   (o_rx0_verdict_ok),
      .o_rx1_valid        (o_rx1_valid),
      .i_rx1_ready        (i_rx1_ready),
      .o_rx1_flit         (o_rx1_flit),
      .o_rx1_arrival      (o_rx1_arrival),
      .o_rx1_verdict_valid(o_rx1_verdict_valid),
      .o_rx1_verdict_ok   (o_rx1_verdict_ok),
      .o_mbx_valid        (o_mbx_valid),
      .i_mbx_ready        (i_mbx_ready),
      .o_mbx_flit         (o_mbx_flit),
      .o_mbx_arrival      (o_mbx_arrival),
      .o_mbx_verdict_valid(o_mbx_verdict_valid),
      .o_mbx_verdict_ok   (o_mbx_verdict_ok)
  );

endmodule
