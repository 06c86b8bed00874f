// Two-stage round-robin picker over many requesters.
module kh_prio_enc2 #(
    parameter int N     = 256,
    parameter int GROUP = 16
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_accept,
    output logic                 o_valid,
    output logic [$clog2(N)-1:0] o_index
);

  localparam int GROUPS = N / GROUP;
  localparam int INDEX_W = $clog2(N);
  localparam int LOCAL_W = $clog2(GROUP);
  localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam logic [LOCAL_W-1:0] LOCAL_LAST = LOCAL_W'(GROUP - 1);
  localparam logic [GROUP_W-1:0] GROUP_LAST = GROUP_W'(GROUPS - 1);

  // STATE
  logic [ GROUPS-1:0]              any_r;  // stage 1
  logic [ GROUPS-1:0][LOCAL_W-1:0] first_r;
  logic [ GROUPS-1:0][LOCAL_W-1:0] local_ptr_r;
  logic [GROUP_W-1:0]              group_ptr_r;
  logic                            valid_r;  // stage 2
  logic [INDEX_W-1:0]              index_r;

  // ACCEPTED PICK
  logic                            accept;
  logic [GROUP_W-1:0]              accept_group;
  logic [LOCAL_W-1:0]              accept_local;

  assign accept = i_accept && valid_r;
  assign accept_group = GROUP_W'(index_r >> LOCAL_W);
  assign accept_local = index_r[LOCAL_W-1:0];

  // Pointers move past the accepted requester now, so both stages already use them this cycle
  logic [ GROUPS-1:0][LOCAL_W-1:0] local_ptr_nxt;
  logic [GROUP_W-1:0]              group_ptr_nxt;

  always_comb begin
    local_ptr_nxt = local_ptr_r;
    group_ptr_nxt = group_ptr_r;
    if (accept) begin
      local_ptr_nxt[accept_group] = (accept_local == LOCAL_LAST) ? '0 : accept_local + 1'b1;
      group_ptr_nxt = (accept_group == GROUP_LAST) ? '0 : accept_group + 1'b1;
    end
  end

  // STAGE 1: FIRST REQUEST IN EACH GROUP
  // The accepted request is masked here because it is still high in this cycle.
  logic [N-1:0] req;
  logic [GROUPS-1:0] any_nxt;
  logic [GROUPS-1:0][LOCAL_W-1:0] first_nxt;

  always_comb begin
    req = i_req;
    if (accept) begin
      req[index_r] = 1'b0;
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP-1:0] group_req;
      logic upper_any;
      logic [LOCAL_W-1:0] upper_index;
      logic [LOCAL_W-1:0] lower_index;

      group_req   = req[group*GROUP+:GROUP];
      upper_any   = 1'b0;
      upper_index = '0;
      lower_index = '0;
      for (int index = GROUP - 1; index >= 0; index--) begin
        if (group_req[index] && LOCAL_W'(index) >= local_ptr_nxt[group]) begin
          upper_any   = 1'b1;
          upper_index = LOCAL_W'(index);
        end
        if (group_req[index]) begin
          lower_index = LOCAL_W'(index);
        end
      end
      any_nxt[group]   = |group_req;
      first_nxt[group] = upper_any ? upper_index : lower_index;
    end
  end

  // STAGE 2: GROUP PICK
  // A group whose stage 1 entry is the request accepted now is stale, so it sits out one cycle.
  logic [ GROUPS-1:0] group_any;
  logic               group_upper_any;
  logic [GROUP_W-1:0] group_upper;
  logic [GROUP_W-1:0] group_lower;
  logic [GROUP_W-1:0] group_pick;

  always_comb begin
    group_any = any_r;
    if (accept && first_r[accept_group] == accept_local) begin
      group_any[accept_group] = 1'b0;
    end
  end

  always_comb begin
    group_upper_any = 1'b0;
    group_upper = '0;
    group_lower = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group] && GROUP_W'(group) >= group_ptr_nxt) begin
        group_upper_any = 1'b1;
        group_upper = GROUP_W'(group);
      end
      if (group_any[group]) begin
        group_lower = GROUP_W'(group);
      end
    end
  end

  assign group_pick = group_upper_any ? group_upper : group_lower;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_r       <= '0;
      local_ptr_r <= '0;
      group_ptr_r <= '0;
      valid_r     <= 1'b0;
      index_r     <= '0;
    end else begin
      any_r       <= any_nxt;
      local_ptr_r <= local_ptr_nxt;
      group_ptr_r <= group_ptr_nxt;
      valid_r     <= |group_any;
      index_r     <= INDEX_W'({group_pick, first_r[group_pick]});
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= first_nxt;
  end

  assign o_valid = valid_r;
  assign o_index = index_r;

  // ASSERTIONS
  if (GROUP < 2 || N % GROUP != 0 || (1 << LOCAL_W) != GROUP) begin : g_group_check
    $error("kh_prio_enc2: GROUP must be a power of two that divides N");
  end

  logic [N-1:0][INDEX_W+1:0] wait_count_r;  // accepted picks of others while a request waits

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!i_req[index] || (accept && index_r == INDEX_W'(index))) begin
          wait_count_r[index] <= '0;
        end else if (accept) begin
          wait_count_r[index] <= wait_count_r[index] + 1'b1;
        end
      end
    end
  end

  a_accept_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_valid);
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> 32'(o_index) < N);

  for (genvar index = 0; index < N; index++) begin : g_fair
    a_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_count_r[index]) <= N);
  end

endmodule
