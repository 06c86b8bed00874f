// Registered copies of the block reset, one for each reset tree.
module kh_rst_stage #(
    parameter int unsigned NUM_COPY = 2
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    output logic [NUM_COPY-1:0] o_rst_n
);

  // The copies clear as the port falls and are released on a clock edge. So the trees behind
  // them are in reset from the fall, also at the first edge after power-up, and only the
  // release is a timed path from the port. Each copy is its own flop, because synthesis would
  // otherwise merge flops with one input and leave one copy driving every tree.
  for (genvar copy = 0; copy < NUM_COPY; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge i_clk or negedge i_rst_n) begin
      if (!i_rst_n) begin
        o_rst_n[copy] <= 1'b0;
      end else begin
        o_rst_n[copy] <= i_rst_n;
      end
    end
  end

endmodule
