// Testbench wrapper that flattens the struct and array ports of kh_err.
module tb_err
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI      = 32,
    parameter int unsigned NUM_LOG_SRC = 8,
    parameter int unsigned NUM_TD_SRC  = 10
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       rb_valid,
    input  logic                                       rb_write,
    input  logic [                                3:0] rb_region,
    input  logic [                                5:0] rb_line,
    input  logic [                         DATA_W-1:0] rb_wdata,
    input  logic [                         STRB_W-1:0] rb_wstrb,
    output logic                                       rsp_err,
    output logic [                         DATA_W-1:0] rsp_rdata,
    input  logic [                   NUM_COUNTERS-1:0] ctr,
    input  logic [                         NODE_W-1:0] node_id,
    input  logic [NUM_ECC_SRC*$bits(kh_ecc_rpt_t)-1:0] ecc,
    input  logic [                    NUM_LOG_SRC-1:0] log_valid,
    output logic [                    NUM_LOG_SRC-1:0] log_ready,
    input  logic [NUM_LOG_SRC*$bits(kh_log_rec_t)-1:0] log_data,
    input  logic [                    NUM_LOG_SRC-1:0] log_lost,
    input  logic [                     NUM_TD_SRC-1:0] td_busy_in,
    output logic                                       td_pulse,
    output logic [                           VI_W-1:0] td_pulse_vi,
    output logic                                       td_pulse_ecc,
    output logic                                       td_busy,
    output logic [                           VI_W-1:0] td_vi
);

  kh_rb_req_t   rb_req;
  kh_rb_rsp_t   rb_rsp;
  kh_log_rec_t  log_rec  [NUM_LOG_SRC];
  kh_teardown_t teardown;
  kh_td_state_t td_state;

  assign rb_req = '{
          valid: rb_valid,
          write: rb_write,
          priv: 1'b1,
          region: kh_rb_region_e'(rb_region),
          vi: '0,
          chan: '0,
          line: rb_line,
          wdata: rb_wdata,
          wstrb: rb_wstrb
      };
  assign rsp_err = rb_rsp.err;
  assign rsp_rdata = rb_rsp.rdata;
  assign td_pulse = teardown.valid;
  assign td_pulse_vi = teardown.vi;
  assign td_pulse_ecc = teardown.ecc;
  assign td_busy = td_state.busy;
  assign td_vi = td_state.vi;

  for (genvar source = 0; source < NUM_LOG_SRC; source++) begin : g_log
    assign log_rec[source] = log_data[source*$bits(kh_log_rec_t)+:$bits(kh_log_rec_t)];
  end

  kh_err #(
      .NUM_VI     (NUM_VI),
      .NUM_LOG_SRC(NUM_LOG_SRC),
      .NUM_TD_SRC (NUM_TD_SRC)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_rb_req   (rb_req),
      .o_rb_rsp   (rb_rsp),
      .i_ctr      (ctr),
      .i_node_id  (node_id),
      .i_ecc      (ecc),
      .i_log_valid(log_valid),
      .o_log_ready(log_ready),
      .i_log      (log_rec),
      .i_log_lost (log_lost),
      .i_td_busy  (td_busy_in),
      .o_teardown (teardown),
      .o_td_state (td_state)
  );

endmodule
