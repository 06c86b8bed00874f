// Round-robin arbiter with a combinational grant from a registered pointer.
module kh_rr_arb #(
    parameter int N = 4
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic [                      N-1:0] i_req,
    input  logic                               i_accept,
    output logic [                      N-1:0] o_grant,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] o_grant_index,
    output logic                               o_valid
);

  localparam int INDEX_W = N > 1 ? $clog2(N) : 1;
  localparam logic [INDEX_W-1:0] LAST = INDEX_W'(N - 1);

  logic [INDEX_W-1:0] pointer_r;  // highest priority requester
  logic [      N-1:0] req;
  logic [      N-1:0] upper_req;
  logic               upper_any;
  logic [INDEX_W-1:0] upper_index;
  logic [INDEX_W-1:0] lower_index;
  logic [INDEX_W-1:0] grant_index;

  // Requests are ignored in reset so the grant outputs stay low
  assign req = i_req & {N{i_rst_n}};

  // PICK
  always_comb begin
    for (int index = 0; index < N; index++) begin
      upper_req[index] = req[index] && (INDEX_W'(index) >= pointer_r);
    end
  end

  assign upper_any = |upper_req;

  always_comb begin
    upper_index = '0;
    lower_index = '0;
    for (int index = N - 1; index >= 0; index--) begin
      if (upper_req[index]) begin
        upper_index = INDEX_W'(index);
      end
      if (req[index]) begin
        lower_index = INDEX_W'(index);
      end
    end
  end

  assign grant_index = upper_any ? upper_index : lower_index;
  assign o_valid = |req;
  assign o_grant_index = grant_index;

  always_comb begin
    o_grant = '0;
    o_grant[grant_index] = o_valid;
  end

  // POINTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (i_accept && o_valid) begin
      pointer_r <= (grant_index == LAST) ? '0 : grant_index + 1'b1;
    end
  end

  // ASSERTIONS
  logic [N-1:0][INDEX_W:0] wait_count_r;  // accepted grants to others while a request waits

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!i_req[index] || (i_accept && o_grant[index])) begin
          wait_count_r[index] <= '0;
        end else if (i_accept && o_valid) begin
          wait_count_r[index] <= wait_count_r[index] + 1'b1;
        end
      end
    end
  end

  a_accept_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_valid);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  for (genvar index = 0; index < N; index++) begin : g_fair
    a_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_count_r[index]) < N);
  end

endmodule
