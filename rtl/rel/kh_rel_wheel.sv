// Lazy timer wheel: per-slot lists through next-pointer RAMs, popped slot by slot behind time.
module kh_rel_wheel
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    localparam int IDX_W = $clog2(NUM_TRACK)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_time,
    input  logic [SLOT_W-1:0] i_max_ahead,            // at least 2, at most NUM_SLOT - 2
    input  logic              i_alloc_link_valid,
    input  logic [ IDX_W-1:0] i_alloc_link_index,
    input  logic [TIME_W-1:0] i_alloc_link_deadline,
    input  logic              i_pipe_link_valid,
    input  logic [ IDX_W-1:0] i_pipe_link_index,
    input  logic [TIME_W-1:0] i_pipe_link_deadline,
    output logic              o_pop_valid,
    output logic [ IDX_W-1:0] o_pop_index,
    input  logic              i_pop_take,
    output logic              o_load,                 // the candidate is replaced
    output logic [ IDX_W-1:0] o_load_index,
    output logic              o_advance,

    // A next pointer that cannot be read ends its list there
    output logic        o_ecc_corrected,
    output logic        o_ecc_lost,
    output logic [15:0] o_ecc_index
);

  // Allocation links and pipeline links each own a list set and a next-pointer RAM, so
  // both can link in one cycle. The cursor pops slot c of list set 0, then of set 1.
  localparam int NUM_LIST = 2;
  localparam int NEXT_W = IDX_W + 1;  // {more, index}
  localparam logic [TIME_W-1:0] SLOT_TIME = TIME_W'(1 << GRAN_W);

  // CURSOR
  logic [SLOT_W-1:0] cursor_r;
  logic [TIME_W-1:0] cursor_time_r;  // start of the cursor slot
  logic [TIME_W-1:0] cursor_end_r;
  logic slot_ready;
  logic advance;

  // LISTS
  logic [IDX_W-1:0] head_r[NUM_LIST][NUM_SLOT];
  logic [NUM_SLOT-1:0] head_valid_r[NUM_LIST];

  // LINK STAGES
  logic [NUM_LIST-1:0] link_in_valid;
  logic [IDX_W-1:0] link_in_index[NUM_LIST];
  logic [TIME_W-1:0] link_in_deadline[NUM_LIST];
  logic [NUM_LIST-1:0] link_valid_r;
  logic [IDX_W-1:0] link_index_r[NUM_LIST];
  logic [SLOT_W-1:0] link_slot_r[NUM_LIST];
  logic [SLOT_W-1:0] link_slot[NUM_LIST];
  logic [NUM_LIST-1:0] link_now;  // deadline in the cursor slot or already past
  logic [NUM_LIST-1:0] link_now_r;
  logic advance_r;
  logic [SLOT_W-1:0] insert_slot[NUM_LIST];
  logic [NUM_LIST-1:0] insert_cursor;  // insert into the slot being popped

  // POP ENGINE
  logic cand_valid_r;
  logic [IDX_W-1:0] cand_index_r;
  logic rd_pending_r;
  logic rd_list_r;
  logic load;
  logic load_more;
  logic load_list;
  logic [IDX_W-1:0] load_index;
  logic [NUM_LIST-1:0] next_rd_en;
  logic [NEXT_W-1:0] next_rd_data[NUM_LIST];
  logic [NEXT_W-1:0] next_rd_code[NUM_LIST];
  logic [NUM_LIST-1:0] next_corrected;
  logic [NUM_LIST-1:0] next_lost;
  logic [NEXT_W-1:0] next_wr_data[NUM_LIST];

  assign link_in_valid = {i_pipe_link_valid, i_alloc_link_valid};
  assign link_in_index[0] = i_alloc_link_index;
  assign link_in_index[1] = i_pipe_link_index;
  assign link_in_deadline[0] = i_alloc_link_deadline;
  assign link_in_deadline[1] = i_pipe_link_deadline;

  // SLOT CHOICE
  // A deadline goes into its own slot counted from the cursor, or into the cursor slot once it
  // is due. The insert is one cycle later, so a due entry follows the cursor if it has moved.
  for (genvar list = 0; list < NUM_LIST; list++) begin : g_slot
    logic [TIME_W-1:0] ahead_time;
    logic [TIME_W-GRAN_W-1:0] ahead_raw;
    logic [SLOT_W-1:0] ahead;

    assign ahead_time = link_in_deadline[list] - cursor_time_r;
    assign ahead_raw  = ahead_time[TIME_W-1:GRAN_W];

    always_comb begin
      if (ahead_time[TIME_W-1]) begin
        ahead = '0;
      end else if (ahead_raw > (TIME_W - GRAN_W)'(i_max_ahead)) begin
        ahead = i_max_ahead;
      end else begin
        ahead = ahead_raw[SLOT_W-1:0];
      end
    end

    assign link_slot[list] = cursor_r + ahead;
    assign link_now[list] = ahead == '0;
    assign insert_slot[list] = (link_now_r[list] && advance_r) ? cursor_r : link_slot_r[list];
    assign insert_cursor[list] = link_valid_r[list] && insert_slot[list] == cursor_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= '0;
      advance_r    <= 1'b0;
    end else begin
      link_valid_r <= link_in_valid;
      advance_r    <= advance;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int list = 0; list < NUM_LIST; list++) begin
      link_index_r[list] <= link_in_index[list];
      link_slot_r[list]  <= link_slot[list];
    end
    link_now_r <= link_now;
  end

  // CURSOR AND POPS
  assign slot_ready = !(i_time - cursor_end_r >= TIME_W'(1) << (TIME_W - 1));
  // While a next pointer is being read, the cursor slot head is stale and the list goes on
  // from the read data, so a list drains at one entry per cycle.
  assign load_more = rd_pending_r ? next_rd_data[rd_list_r][IDX_W] :
      (head_valid_r[0][cursor_r] || head_valid_r[1][cursor_r]);
  assign load_list = rd_pending_r ? rd_list_r : !head_valid_r[0][cursor_r];
  assign load_index = rd_pending_r ? next_rd_data[rd_list_r][IDX_W-1:0] :
      head_r[load_list][cursor_r];
  // An insert into the cursor slot holds the pop and the cursor for a cycle, so the new head is
  // neither skipped nor chained behind an entry that is leaving.
  assign load = slot_ready && (!cand_valid_r || i_pop_take) && load_more && !(|insert_cursor);
  assign advance = slot_ready && !rd_pending_r && !head_valid_r[0][cursor_r] &&
      !head_valid_r[1][cursor_r] && !(|insert_cursor);

  assign o_pop_valid = cand_valid_r;
  assign o_pop_index = cand_index_r;
  assign o_load = load;
  assign o_load_index = load_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cursor_r      <= '0;
      cursor_time_r <= i_time;
      cursor_end_r  <= i_time + SLOT_TIME;
      cand_valid_r  <= 1'b0;
      rd_pending_r  <= 1'b0;
      rd_list_r     <= 1'b0;
    end else begin
      if (advance) begin
        cursor_r      <= cursor_r + 1'b1;
        cursor_time_r <= cursor_end_r;
        cursor_end_r  <= cursor_end_r + SLOT_TIME;
      end
      if (load) begin
        cand_valid_r <= 1'b1;
        rd_list_r    <= load_list;
      end else if (i_pop_take) begin
        cand_valid_r <= 1'b0;
      end
      rd_pending_r <= load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cand_index_r <= load_index;
    end
  end

  // HEADS
  // Inserts go to the head of a list. The pop engine is the only writer of the cursor slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int list = 0; list < NUM_LIST; list++) begin
        head_valid_r[list] <= '0;
      end
    end else begin
      if (rd_pending_r && !load) begin
        head_valid_r[rd_list_r][cursor_r] <= next_rd_data[rd_list_r][IDX_W];
      end
      for (int list = 0; list < NUM_LIST; list++) begin
        if (link_valid_r[list]) begin
          head_valid_r[list][insert_slot[list]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pending_r && !load) begin
      head_r[rd_list_r][cursor_r] <= next_rd_data[rd_list_r][IDX_W-1:0];
    end
    for (int list = 0; list < NUM_LIST; list++) begin
      if (link_valid_r[list]) begin
        head_r[list][insert_slot[list]] <= link_index_r[list];
      end
    end
  end

  // NEXT POINTERS
  for (genvar list = 0; list < NUM_LIST; list++) begin : g_next
    assign next_rd_en[list] = load && (load_list == 1'(list));
    // While this list's next pointer is in flight, the cursor head is the read data
    assign next_wr_data[list] = (insert_cursor[list] && rd_pending_r && rd_list_r == 1'(list)) ?
        next_rd_data[list] : {head_valid_r[list][insert_slot[list]], head_r[list][insert_slot[list]]};

    // Only linked entries are read, and a link writes the word first, so no reset is needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic rd_valid;  // same as rd_pending_r for this list
    /* verilator lint_on UNUSEDSIGNAL */

    kh_ram_ecc_1r1w #(
        .DEPTH  (NUM_TRACK),
        .DATA_W (NEXT_W),
        .OUT_REG(1'b0)
    ) u_next (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_wr_en            (link_valid_r[list]),
        .i_wr_addr          (link_index_r[list]),
        .i_wr_data          (next_wr_data[list]),
        .i_rd_en            (next_rd_en[list]),
        .i_rd_addr          (load_index),
        .o_rd_valid         (rd_valid),
        .o_rd_data          (next_rd_code[list]),
        .o_err_corrected    (next_corrected[list]),
        .o_err_uncorrectable(next_lost[list])
    );

    // A lost pointer reads as the end of the list, and the entries behind it are rescued
    assign next_rd_data[list] = next_lost[list] ? '0 : next_rd_code[list];
  end

  // ECC REPORT
  // Every next pointer read is used, by the pop engine or by an insert into the cursor slot.
  assign o_ecc_corrected = rd_pending_r && next_corrected[rd_list_r];
  assign o_ecc_lost = rd_pending_r && next_lost[rd_list_r];
  assign o_ecc_index = 16'(cand_index_r);
  assign o_advance = advance;

  // ASSERTIONS
  for (genvar list = 0; list < NUM_LIST; list++) begin : g_check
    a_insert_not_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_valid_r[list] |-> SLOT_W'(insert_slot[list] - cursor_r) <= SLOT_W'(NUM_SLOT - 2));
  end
  a_max_ahead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_max_ahead >= SLOT_W'(2) && i_max_ahead <= SLOT_W'(NUM_SLOT - 2));
  a_take_needs_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_take |-> cand_valid_r);
  a_cursor_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_time - cursor_time_r >= TIME_W'(1) << (TIME_W - 1)));

endmodule
