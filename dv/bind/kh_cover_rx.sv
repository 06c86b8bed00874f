// Cover point of kh_rx_wr: a page fault in a burst of a packet whose earlier burst was written.
module kh_cover_rx #(
    parameter int NUM_ENTRY = 8,
    parameter int ENTRY_W   = 3
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_alloc,
    input logic [ENTRY_W-1:0] i_alloc_entry,
    input logic               i_b_valid,
    input logic [ENTRY_W-1:0] i_b_entry,
    input logic               i_b_ok,
    input logic               i_b_page_fault
);

  logic [NUM_ENTRY-1:0] written_r;  // a burst of the packet came back without a fault

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      for (int entry = 0; entry < NUM_ENTRY; entry++) begin
        if (i_alloc && i_alloc_entry == ENTRY_W'(entry)) begin
          written_r[entry] <= 1'b0;
        end else if (i_b_valid && i_b_ok && i_b_entry == ENTRY_W'(entry)) begin
          written_r[entry] <= 1'b1;
        end
      end
    end
  end

  c_fault_mid_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid && i_b_page_fault && written_r[i_b_entry]);

endmodule

bind kh_rx_wr kh_cover_rx #(
    .NUM_ENTRY(RX_NUM_ENTRY),
    .ENTRY_W  (RX_ENTRY_W)
) u_cover_rx (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc       (job_push),
    .i_alloc_entry (alloc_entry),
    .i_b_valid     (i_b_valid),
    .i_b_entry     (b_entry),
    .i_b_ok        (i_b.fault == MFLT_NONE),
    .i_b_page_fault(i_b.fault == MFLT_PAGE)
);
