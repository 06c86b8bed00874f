// Per-VI live counts in SECDED RAMs and the teardown busy flag.
module kh_rel_count
  import kh_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    localparam int VIX_W = $clog2(NUM_VI),
    localparam int IDX_W = $clog2(NUM_TRACK)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_hold,   // no event may issue in this cycle

    // Updates
    input logic                 i_launch,        // allocation of a VI in range
    input logic [    VIX_W-1:0] i_launch_vi,
    input logic [    IDX_W-1:0] i_launch_index,
    input logic                 i_free_read,     // entry event in stage 2
    input logic [    VIX_W-1:0] i_free_read_vi,
    input logic                 i_free,          // the same event frees its entry in stage 3
    input logic [NUM_TRACK-1:0] i_live_nxt,
    input logic                 i_orphan,        // an entry was found with no VI

    // Teardown
    input  logic             i_td_valid,
    input  logic [VIX_W-1:0] i_td_vi,
    input  logic             i_td_hold,   // a source still holds launches from before the teardown
    output logic             o_td_busy,
    output logic             o_td_late,   // this launch belongs to the running teardown's VI

    // ECC report of the cycle
    output logic [      2:0] o_ecc_corrected,
    output logic [      2:0] o_ecc_uncorrected,
    output logic             o_ecc_valid,        // o_ecc_vi names an uncorrectable word
    output logic [VIX_W-1:0] o_ecc_vi,
    output logic             o_ecc_disable
);

  localparam int CNT_W = $clog2(NUM_TRACK + 1);
  localparam int INIT_DEPTH = 3;  // launch to its empty stage 3 slot

  // Launched and freed counts wrap, and live is their difference modulo 2^CNT_W.
  typedef struct packed {
    logic             lost;   // count not kept since an uncorrectable read
    logic [CNT_W-1:0] count;
  } count_word_t;

  localparam int WORD_W = $bits(count_word_t);
  localparam int RAM_LAUNCHED = 0;
  localparam int RAM_LAUNCHED_TD = 1;
  localparam int RAM_FREED = 2;
  localparam int RAM_FREED_TD = 3;
  localparam count_word_t LOST_WORD = '{lost: 1'b1, count: '0};

  // FIRST LAUNCH OF A VI
  // RAM words are not cleared at reset. A launched count reads as zero until its VI's first
  // launch writes it. That launch also holds the pipeline issue for one cycle, and the freed
  // count is written with zero in the stage 3 slot left empty three cycles later, before any
  // event of the new entry can free it.
  logic [    NUM_VI-1:0] fresh_r;  // launched count of the VI not written since reset
  logic                  fresh_launch;
  logic [INIT_DEPTH-1:0] init_r;
  logic [     VIX_W-1:0] init_vi_r                                                    [INIT_DEPTH];

  assign fresh_launch = i_launch && fresh_r[i_launch_vi];
  assign o_hold = fresh_launch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '1;
      init_r  <= '0;
    end else begin
      if (i_launch) begin
        fresh_r[i_launch_vi] <= 1'b0;
      end
      init_r <= {init_r[INIT_DEPTH-2:0], fresh_launch};
    end
  end

  always_ff @(posedge i_clk) begin
    init_vi_r[0] <= i_launch_vi;
    init_vi_r[1] <= init_vi_r[0];
    init_vi_r[2] <= init_vi_r[1];
  end

  // LAUNCHED COUNT
  // Read at the launch, written one cycle later. The forward holds the last write, because
  // a read in the cycle of a write returns the old word.
  logic                     fresh_rd_r;
  logic                     launch_r;
  logic        [ VIX_W-1:0] launch_vi_r;
  logic                     launched_fwd_r;
  logic        [ VIX_W-1:0] launched_fwd_vi_r;
  count_word_t              launched_fwd_word_r;
  logic        [WORD_W-1:0] launched_rd;
  logic                     launched_corr;
  logic                     launched_uncorr;
  logic                     launched_hit;
  count_word_t              launched_base;
  count_word_t              launched_new;
  logic                     launched_we;
  logic        [ VIX_W-1:0] launched_wr_vi;
  count_word_t              launched_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_r       <= 1'b0;
      launched_fwd_r <= 1'b0;
    end else begin
      launch_r       <= i_launch;
      launched_fwd_r <= launch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_rd_r          <= fresh_r[i_launch_vi];
    launch_vi_r         <= i_launch_vi;
    launched_fwd_vi_r   <= launch_vi_r;
    launched_fwd_word_r <= launched_new;
  end

  assign launched_hit = launched_fwd_r && launched_fwd_vi_r == launch_vi_r;
  assign launched_base = launched_hit ? launched_fwd_word_r : fresh_rd_r ? '0 :
      launched_uncorr ? LOST_WORD : count_word_t'(launched_rd);
  assign launched_new = '{lost: launched_base.lost, count: launched_base.count + 1'b1};
  assign launched_we = launch_r;
  assign launched_wr_vi = launch_vi_r;
  assign launched_wr = launched_new;

  // FREED COUNT
  // Read with the stage 2 entry event, written in stage 3 if it frees the entry.
  logic        [ VIX_W-1:0] free_vi_r;
  logic                     freed_fwd_r;
  logic        [ VIX_W-1:0] freed_fwd_vi_r;
  count_word_t              freed_fwd_word_r;
  logic        [WORD_W-1:0] freed_rd;
  logic                     freed_corr;
  logic                     freed_uncorr;
  logic                     freed_hit;
  count_word_t              freed_base;
  count_word_t              freed_new;
  logic                     freed_we;
  logic        [ VIX_W-1:0] freed_wr_vi;
  count_word_t              freed_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_fwd_r <= 1'b0;
    end else begin
      freed_fwd_r <= freed_we;
    end
  end

  always_ff @(posedge i_clk) begin
    free_vi_r        <= i_free_read_vi;
    freed_fwd_vi_r   <= freed_wr_vi;
    freed_fwd_word_r <= freed_wr;
  end

  assign freed_hit = freed_fwd_r && freed_fwd_vi_r == free_vi_r;
  assign freed_base = freed_hit ? freed_fwd_word_r :
      freed_uncorr ? LOST_WORD : count_word_t'(freed_rd);
  assign freed_new = '{lost: freed_base.lost, count: freed_base.count + 1'b1};
  assign freed_we = init_r[INIT_DEPTH-1] || i_free;
  assign freed_wr_vi = init_r[INIT_DEPTH-1] ? init_vi_r[INIT_DEPTH-1] : free_vi_r;
  assign freed_wr = init_r[INIT_DEPTH-1] ? '0 : freed_new;

  // RAMS
  // Each count has a second copy with the same writes, read only by a teardown, so the
  // read-modify-write ports never wait for it.
  logic [WORD_W-1:0] td_launched_rd;
  logic [WORD_W-1:0] td_freed_rd;
  logic              td_launched_corr;
  logic              td_launched_uncorr;
  logic              td_freed_corr;
  logic              td_freed_uncorr;
  logic              td_read;
  logic [       3:0] rd_valid;

  assign td_read = i_td_valid;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (WORD_W),
      .OUT_REG(1'b0)
  ) u_launched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (launched_we),
      .i_wr_addr          (launched_wr_vi),
      .i_wr_data          (launched_wr),
      .i_rd_en            (i_launch),
      .i_rd_addr          (i_launch_vi),
      .o_rd_valid         (rd_valid[RAM_LAUNCHED]),
      .o_rd_data          (launched_rd),
      .o_err_corrected    (launched_corr),
      .o_err_uncorrectable(launched_uncorr)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (WORD_W),
      .OUT_REG(1'b0)
  ) u_launched_td (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (launched_we),
      .i_wr_addr          (launched_wr_vi),
      .i_wr_data          (launched_wr),
      .i_rd_en            (td_read),
      .i_rd_addr          (i_td_vi),
      .o_rd_valid         (rd_valid[RAM_LAUNCHED_TD]),
      .o_rd_data          (td_launched_rd),
      .o_err_corrected    (td_launched_corr),
      .o_err_uncorrectable(td_launched_uncorr)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (WORD_W),
      .OUT_REG(1'b0)
  ) u_freed (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (freed_we),
      .i_wr_addr          (freed_wr_vi),
      .i_wr_data          (freed_wr),
      .i_rd_en            (i_free_read),
      .i_rd_addr          (i_free_read_vi),
      .o_rd_valid         (rd_valid[RAM_FREED]),
      .o_rd_data          (freed_rd),
      .o_err_corrected    (freed_corr),
      .o_err_uncorrectable(freed_uncorr)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (WORD_W),
      .OUT_REG(1'b0)
  ) u_freed_td (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (freed_we),
      .i_wr_addr          (freed_wr_vi),
      .i_wr_data          (freed_wr),
      .i_rd_en            (td_read),
      .i_rd_addr          (i_td_vi),
      .o_rd_valid         (rd_valid[RAM_FREED_TD]),
      .o_rd_data          (td_freed_rd),
      .o_err_corrected    (td_freed_corr),
      .o_err_uncorrectable(td_freed_uncorr)
  );

  // TEARDOWN
  // The teardown VI's two counts are copied into flops from the teardown read, with the
  // write of the cycle before forwarded, and follow every later write of that VI.
  logic                    td_active_r;
  logic                    td_read_r;
  logic                    td_fresh_r;
  logic                    td_init_r;  // the freed count is still to be written with zero
  logic                    td_loaded_r;
  logic        [VIX_W-1:0] td_vi_r;
  count_word_t             td_launched_r;
  count_word_t             td_freed_r;
  logic                    td_launched_now;
  logic                    td_freed_now;
  logic                    td_launched_last;
  logic                    td_freed_last;
  count_word_t             td_launched_snap;
  count_word_t             td_freed_snap;
  logic                    td_lost;
  logic                    td_lost_r;  // a copy read was uncorrectable, so the count is unknown
  logic                    td_clear;

  assign td_launched_now = launch_r && launch_vi_r == td_vi_r;
  assign td_freed_now = freed_we && freed_wr_vi == td_vi_r;
  assign td_launched_last = launched_fwd_r && launched_fwd_vi_r == td_vi_r;
  assign td_freed_last = freed_fwd_r && freed_fwd_vi_r == td_vi_r;

  always_comb begin
    if (td_launched_now) begin
      td_launched_snap = launched_new;
    end else if (td_launched_last) begin
      td_launched_snap = launched_fwd_word_r;
    end else if (td_fresh_r) begin
      td_launched_snap = '0;
    end else if (td_launched_uncorr) begin
      td_launched_snap = LOST_WORD;
    end else begin
      td_launched_snap = count_word_t'(td_launched_rd);
    end
    if (td_freed_now) begin
      td_freed_snap = freed_wr;
    end else if (td_freed_last) begin
      td_freed_snap = freed_fwd_word_r;
    end else if (td_fresh_r || td_init_r) begin
      td_freed_snap = '0;
    end else if (td_freed_uncorr) begin
      td_freed_snap = LOST_WORD;
    end else begin
      td_freed_snap = count_word_t'(td_freed_rd);
    end
  end

  // Without a count, the busy flag waits for every entry that was live at the teardown.
  // Every one of them ends within the retry bound and DRAIN. An entry that lost its VI is
  // freed without a count, so its VI's live count stays one high, and every teardown after
  // it waits this way until reset.
  logic [NUM_TRACK-1:0] old_r;
  logic                 old_any_r;
  logic                 orphan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orphan_r <= 1'b0;
    end else if (i_orphan) begin
      orphan_r <= 1'b1;
    end
  end

  // LATE LAUNCHES
  // A launch that took its tag before the teardown can reach us long after it, from an output
  // queue of kh_pkt or kh_tx that waits for kh_fmt. The flag stays up while those queues hold
  // such packets, and a launch of the VI meanwhile is fenced and waited for like the others.
  // The hold of the cycle before also counts, because a source lowers it one cycle after its
  // last launch at the earliest.
  logic                 td_hold_r;
  logic                 td_late;
  logic                 td_late_r;  // its count is not in the flops yet
  logic [NUM_TRACK-1:0] late_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_hold_r <= 1'b0;
      td_late_r <= 1'b0;
    end else begin
      td_hold_r <= i_td_hold;
      td_late_r <= td_late;
    end
  end

  assign td_late   = i_launch && td_active_r && i_launch_vi == td_vi_r && (i_td_hold || td_hold_r);
  assign late_mask = td_late ? NUM_TRACK'(1) << i_launch_index : '0;
  assign o_td_late = td_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_r     <= '0;
      old_any_r <= 1'b0;
    end else begin
      old_r     <= i_td_valid ? i_live_nxt : ((old_r | late_mask) & i_live_nxt);
      old_any_r <= |old_r;
    end
  end

  assign td_lost = td_lost_r || orphan_r || td_launched_r.lost || td_freed_r.lost;
  assign td_clear = td_loaded_r && !td_hold_r && !td_late && !td_late_r &&
      (td_lost ? !old_any_r : td_launched_r.count == td_freed_r.count);
  assign o_td_busy = td_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_active_r <= 1'b0;
      td_read_r   <= 1'b0;
      td_loaded_r <= 1'b0;
      td_vi_r     <= '0;
    end else begin
      td_read_r <= i_td_valid;
      if (i_td_valid) begin
        td_active_r <= 1'b1;
        td_loaded_r <= 1'b0;
        td_vi_r     <= i_td_vi;
      end else if (td_read_r) begin
        td_loaded_r <= 1'b1;
      end else if (td_clear) begin
        td_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    td_fresh_r <= fresh_r[i_td_vi];
    if (td_read_r) begin
      td_lost_r <= td_launched_snap.lost || td_freed_snap.lost;
    end
    td_init_r <= (init_r[0] && init_vi_r[0] == i_td_vi) || (init_r[1] && init_vi_r[1] == i_td_vi);
    if (td_read_r) begin
      td_launched_r <= td_launched_snap;
      td_freed_r    <= td_freed_snap;
    end else begin
      if (td_launched_now) begin
        td_launched_r <= launched_new;
      end
      if (td_freed_now) begin
        td_freed_r <= freed_wr;
      end
    end
  end

  // ECC REPORT
  // A forwarded word replaces the RAM data, so its read reports nothing.
  logic [3:0] used_corr;
  logic [3:0] used_uncorr;
  logic       td_used;

  logic       td_launched_used;
  logic       td_freed_used;

  assign td_used = td_read_r;
  assign td_launched_used = td_read_r && !td_launched_now && !td_launched_last && !td_fresh_r;
  assign td_freed_used = td_read_r && !td_freed_now && !td_freed_last && !td_fresh_r && !td_init_r;
  assign used_corr = {
    td_freed_used && td_freed_corr,
    td_launched_used && td_launched_corr,
    i_free && !freed_hit && freed_corr,
    launch_r && !launched_hit && !fresh_rd_r && launched_corr
  };
  assign used_uncorr = {
    td_freed_used && td_freed_uncorr,
    td_launched_used && td_launched_uncorr,
    i_free && !freed_hit && freed_uncorr,
    launch_r && !launched_hit && !fresh_rd_r && launched_uncorr
  };
  assign o_ecc_corrected = 3'(used_corr[0]) + 3'(used_corr[1]) + 3'(used_corr[2]) +
      3'(used_corr[3]);
  assign o_ecc_uncorrected = 3'(used_uncorr[0]) + 3'(used_uncorr[1]) + 3'(used_uncorr[2]) +
      3'(used_uncorr[3]);
  assign o_ecc_valid = |used_uncorr;
  assign o_ecc_vi = used_uncorr[0] ? launch_vi_r : used_uncorr[1] ? free_vi_r : td_vi_r;
  // A teardown read belongs to a VI that is already being torn down
  assign o_ecc_disable = used_uncorr[0] || used_uncorr[1];

  // ASSERTIONS
  a_init_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r[INIT_DEPTH-1] |-> !i_free);
  a_free_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> rd_valid[RAM_FREED]);
  a_launch_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_r |-> rd_valid[RAM_LAUNCHED]);
  a_td_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      td_used |-> rd_valid[RAM_LAUNCHED_TD] && rd_valid[RAM_FREED_TD]);
  a_live_within_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      td_loaded_r && !td_lost |-> CNT_W'(td_launched_r.count - td_freed_r.count) <= CNT_W'(NUM_TRACK));

endmodule
