// Cover points of kh_net at its ports: both VCs out of credit, a loaded path failing, an answer passing VC1 data.
module kh_cover_net #(
    parameter int NUM_PATH = 4,
    parameter int PATH_W   = 4,
    parameter int TIME_W   = 32,
    parameter int CREDITS  = 64
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_tx_valid,
    input logic              i_tx_vc,
    input logic [       1:0] i_tx_credit,
    input logic              i_vc0_wait,
    input logic [       4:0] i_vc0_need,
    input logic              i_vc1_wait,
    input logic [       4:0] i_vc1_need,
    input logic              i_ans_wait,
    input logic              i_path_req,
    input logic [PATH_W-1:0] i_path_id,
    input logic [      15:0] i_path_status,
    input logic [TIME_W-1:0] i_time,
    input logic [      23:0] i_timeout,
    input logic              i_answer_taken,
    input logic              i_vc1_data_waits
);

  localparam int CREDIT_W = $clog2(CREDITS + 1);

  // LINK CREDITS
  logic [CREDIT_W-1:0] credit_r[2];

  always_ff @(posedge i_clk) begin
    for (int vc = 0; vc < 2; vc++) begin
      if (!i_rst_n) begin
        credit_r[vc] <= CREDIT_W'(CREDITS);
      end else begin
        credit_r[vc] <= credit_r[vc] + CREDIT_W'(i_tx_credit[vc])
            - CREDIT_W'(i_tx_valid && i_tx_vc == vc[0]);
      end
    end
  end

  // A VC is out of credit when what waits on it needs more flits than the link has credits for
  logic vc0_starved;
  logic vc1_starved;

  assign vc0_starved = i_vc0_wait && 32'(credit_r[0]) < 32'(i_vc0_need);
  assign vc1_starved = (i_vc1_wait && 32'(credit_r[1]) < 32'(i_vc1_need)) ||
      (i_ans_wait && credit_r[1] == '0);

  // PATHS
  // A packet counts as on its path until its timeout has run.
  logic [NUM_PATH-1:0] sent_r;
  logic [  TIME_W-1:0] sent_time_r[NUM_PATH];
  logic [        15:0] status_r;
  logic [NUM_PATH-1:0] loaded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r   <= '0;
      status_r <= '0;
    end else begin
      status_r <= i_path_status;
      if (i_path_req && 32'(i_path_id) < NUM_PATH) begin
        sent_r[i_path_id]      <= 1'b1;
        sent_time_r[i_path_id] <= i_time;
      end
    end
  end

  always_comb begin
    for (int path = 0; path < NUM_PATH; path++) begin
      loaded[path] = sent_r[path] && i_time - sent_time_r[path] < TIME_W'(i_timeout);
    end
  end

  // COVER POINTS
  c_both_vcs_out_of_credit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) vc0_starved && vc1_starved);
  c_answer_passes_vc1_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_answer_taken && i_vc1_data_waits);
  c_path_fails_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_path_status[NUM_PATH-1:0] & ~status_r[NUM_PATH-1:0] & loaded) != '0);

endmodule

bind kh_net kh_cover_net #(
    .NUM_PATH(NUM_PATH),
    .PATH_W  ($bits(o_path_id)),
    .TIME_W  ($bits(i_time)),
    .CREDITS (RX_CREDITS)
) u_cover_net (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_tx_valid      (o_tx_valid),
    .i_tx_vc         (o_tx_vc),
    .i_tx_credit     (i_tx_credit),
    .i_vc0_wait      (i_vc0_valid),
    .i_vc0_need      (5'(i_vc0_side.nflits)),
    .i_vc1_wait      (i_vc1_valid),
    .i_vc1_need      (5'(i_vc1_side.nflits)),
    .i_ans_wait      (i_ans_valid),
    .i_path_req      (i_path_req),
    .i_path_id       (o_path_id),
    .i_path_status   (o_path_status),
    .i_time          (i_time),
    .i_timeout       (i_cfg.timeout),
    .i_answer_taken  (o_rx_answer_valid && i_rx_answer_ready),
    .i_vc1_data_waits(o_rx_valid[1] && !i_rx_ready[1])
);
