// Mailbox quiet period after reset: no message is taken until one lifetime has passed.
module kh_mbx_quiet
  import kh_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_lifetime,
    input  logic              i_lifetime_written,
    input  logic              i_clearing,          // dedup table clear after reset
    output logic              o_quiet
);

  typedef enum logic [1:0] {
    QUIET_WAIT,
    QUIET_COUNT,
    QUIET_DONE
  } kh_quiet_e;

  kh_quiet_e              state_r;
  logic      [TIME_W-1:0] left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= QUIET_WAIT;
      left_r  <= '0;
      o_quiet <= 1'b1;
    end else begin
      unique case (state_r)
        QUIET_WAIT: begin
          if (i_lifetime_written) begin
            state_r <= (i_lifetime == '0) ? QUIET_DONE : QUIET_COUNT;
            left_r  <= i_lifetime;
          end
        end
        QUIET_COUNT: begin
          left_r <= left_r - 1'b1;
          if (left_r == TIME_W'(1)) begin
            state_r <= QUIET_DONE;
          end
        end
        default: ;
      endcase
      o_quiet <= i_clearing || state_r != QUIET_DONE;
    end
  end

  // ASSERTIONS
  a_quiet_until_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != QUIET_DONE |=> o_quiet);

endmodule
