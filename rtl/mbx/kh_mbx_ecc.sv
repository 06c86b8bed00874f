// Mailbox SECDED report: counts and one uncorrectable read per cycle, registered.
module kh_mbx_ecc
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter int unsigned NUM_SETS = LARGE_NUM_DEDUP / DEDUP_WAYS,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Register path, one cycle after its read. Its VI is disabled alone in its cycle.
    input  logic        [           1:0] i_rb_corrected,
    input  logic                         i_rb_uncorrectable,
    input  logic        [      VI_W-1:0] i_rb_vi,
    // Decided packet: context and pointer words {rtail, head, context}
    input  logic                         i_dec_words_used,
    input  logic        [           2:0] i_dec_words_corrected,
    input  logic        [           2:0] i_dec_words_uncorrectable,
    input  logic        [      VI_W-1:0] i_dec_vi,
    // Decided packet: dedup ways
    input  logic                         i_dec_ways_used,
    input  logic        [DEDUP_WAYS-1:0] i_dec_ways_corrected,
    input  logic        [DEDUP_WAYS-1:0] i_dec_ways_uncorrectable,
    input  logic        [     SET_W-1:0] i_dec_set,
    // Context line read for a merge
    input  logic                         i_merge_corrected,
    input  logic                         i_merge_uncorrectable,
    input  logic        [      VI_W-1:0] i_merge_vi,
    output kh_ecc_rpt_t                  o_ecc
);

  localparam int unsigned CNT_MAX = (1 << ECC_CNT_W) - 1;
  localparam int unsigned DECISION_READS = 3 + DEDUP_WAYS;  // three words and the ways
  localparam int unsigned OTHER_READS = 3;  // two register-path words, one merge read
  localparam int unsigned PEAK_READS = DECISION_READS + OTHER_READS;
  localparam int unsigned CARRY_MAX = (PEAK_READS - CNT_MAX) * (2 * MBX_NUM_SLOT + 1);
  localparam int unsigned CARRY_W = $clog2(CARRY_MAX + 1);
  localparam int unsigned SUM_W = $clog2(CARRY_MAX + PEAK_READS + 1);

  function automatic logic [SUM_W-1:0] count(input logic [DEDUP_WAYS-1:0] bits);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int bit_index = 0; bit_index < DEDUP_WAYS; bit_index++) begin
      total = total + SUM_W'(bits[bit_index]);
    end
    return total;
  endfunction

  logic        [     SUM_W-1:0] corrected;
  logic        [     SUM_W-1:0] corrected_total;
  logic        [ ECC_CNT_W-1:0] corrected_sent;
  logic        [     SUM_W-1:0] carry_nxt;
  logic        [   CARRY_W-1:0] carry_r;
  logic        [     SUM_W-1:0] uncorrectable;
  logic        [           2:0] words_corrected;
  logic        [           2:0] words_bad;
  logic        [DEDUP_WAYS-1:0] ways_corrected;
  logic        [DEDUP_WAYS-1:0] ways_bad;
  logic        [ MBX_WAY_W-1:0] bad_way;
  kh_ecc_rpt_t                  report;

  assign words_corrected = i_dec_words_used ? i_dec_words_corrected : '0;
  assign words_bad = i_dec_words_used ? i_dec_words_uncorrectable : '0;
  assign ways_corrected = i_dec_ways_used ? i_dec_ways_corrected : '0;
  assign ways_bad = i_dec_ways_used ? i_dec_ways_uncorrectable : '0;

  // READ COUNTS
  assign corrected = count(
      {1'b0, words_corrected}
  ) + count(
      ways_corrected
  ) + count(
      {2'b0, i_rb_corrected}
  ) + SUM_W'(i_merge_corrected);
  assign uncorrectable = count(
      {1'b0, words_bad}
  ) + count(
      ways_bad
  ) + SUM_W'(i_rb_uncorrectable) + SUM_W'(i_merge_uncorrectable);

  // Up to ten corrected reads can fall in one cycle, so what the field cannot
  // take is carried into the following cycles. A decision brings at most
  // seven and good verdicts come at least two cycles apart, with at most
  // MBX_NUM_SLOT packets waiting, which keeps the carry within CARRY_MAX.
  assign corrected_total = corrected + SUM_W'(carry_r);
  assign corrected_sent = (32'(corrected_total) > CNT_MAX) ? ECC_CNT_W'(CNT_MAX)
      : ECC_CNT_W'(corrected_total);
  assign carry_nxt = corrected_total - SUM_W'(corrected_sent);

  always_comb begin
    bad_way = '0;
    for (int way = DEDUP_WAYS - 1; way >= 0; way--) begin
      if (ways_bad[way]) begin
        bad_way = MBX_WAY_W'(way);
      end
    end
  end

  // A request to disable a VI names the VI, ahead of any other error of the cycle
  always_comb begin
    report = '0;
    report.corrected = corrected_sent;
    report.uncorrected = ECC_CNT_W'(uncorrectable);
    if (i_rb_uncorrectable) begin
      report.ram = ECC_RAM_MBX_PTR;
      report.index = ECC_INDEX_W'(i_rb_vi);
      report.disable_vi = 1'b1;
    end else if (words_bad != '0) begin
      report.ram = words_bad[0] ? ECC_RAM_MBX_CTX : ECC_RAM_MBX_PTR;
      report.index = ECC_INDEX_W'(i_dec_vi);
      report.disable_vi = 1'b1;
    end else if (ways_bad != '0) begin
      report.ram   = ECC_RAM_MBX_WAY0 + 8'(bad_way);
      report.index = ECC_INDEX_W'(i_dec_set);
    end else if (i_merge_uncorrectable) begin
      report.ram   = ECC_RAM_MBX_CTX;
      report.index = ECC_INDEX_W'(i_merge_vi);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc   <= '0;
      carry_r <= '0;
    end else begin
      o_ecc   <= report;
      carry_r <= CARRY_W'(carry_nxt);
    end
  end

  // ASSERTIONS
  a_one_disable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rb_uncorrectable && i_dec_words_used && i_dec_words_uncorrectable != '0));

  a_carry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(carry_nxt) <= CARRY_MAX);

  // A decision with a bad word reports no way, so at most six fall in one cycle
  a_uncorrected_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(uncorrectable) <= CNT_MAX);

endmodule
