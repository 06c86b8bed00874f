// ECC RAM code of every corrected or uncorrectable read of a SECDED RAM wrapper.
module kh_cover_ecc (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_corrected,
    input logic i_uncorrectable,
    input logic i_job             // the word is a served job's, in the RDMA message table
);

  // RAM CODE FROM THE INSTANCE PATH
  // The wrapper has no code of its own, so the code comes from where it sits. The RDMA
  // message table holds messages (0x21) and served jobs (0x22), so it is counted from a
  // second instance bound into kh_tx_msg, which knows the entry, and not from its wrapper.
  function automatic bit ends_with(string path, string suffix);
    if (suffix.len() > path.len()) begin
      return 1'b0;
    end
    return path.substr(path.len() - suffix.len(), path.len() - 1) == suffix;
  endfunction

  function automatic logic [7:0] code_of(string path);
    if (ends_with(path, "_regs.u_ctx_ram.u_cover_ecc")) return 8'h01;
    if (ends_with(path, "_pdid.u_ram.u_cover_ecc")) return 8'h08;
    if (ends_with(path, "_pkt.u_code.u_cover_ecc")) return 8'h09;
    if (ends_with(path, "_cmd.g_chan[0].u_ram.u_cover_ecc")) return 8'h0A;
    if (ends_with(path, "_cmd.g_chan[1].u_ram.u_cover_ecc")) return 8'h0A;
    if (ends_with(path, "_cmd.g_chan[2].u_ram.u_cover_ecc")) return 8'h0A;
    if (ends_with(path, "_cmd.g_chan[3].u_ram.u_cover_ecc")) return 8'h0A;
    if (ends_with(path, "_store.u_static_ram.u_cover_ecc")) return 8'h10;
    if (ends_with(path, "_store.u_owner_ram.u_cover_ecc")) return 8'h10;
    if (ends_with(path, "_store.u_dyn_ram.u_cover_ecc")) return 8'h10;
    if (ends_with(path, "_store.u_depart_ram.u_cover_ecc")) return 8'h11;
    if (ends_with(path, "_free.u_cover_ecc_free")) return 8'h12;
    if (ends_with(path, "_wheel.g_next[0].u_next.u_cover_ecc")) return 8'h13;
    if (ends_with(path, "_wheel.g_next[1].u_next.u_cover_ecc")) return 8'h13;
    if (ends_with(path, "_store.u_msg_ram.u_cover_ecc")) return 8'h14;
    if (ends_with(path, "_store.u_msg_tag_ram.u_cover_ecc")) return 8'h14;
    if (ends_with(path, "_count.u_launched.u_cover_ecc")) return 8'h15;
    if (ends_with(path, "_count.u_launched_td.u_cover_ecc")) return 8'h15;
    if (ends_with(path, "_count.u_freed.u_cover_ecc")) return 8'h15;
    if (ends_with(path, "_count.u_freed_td.u_cover_ecc")) return 8'h15;
    if (ends_with(path, "_store.u_path_ram.u_cover_ecc")) return 8'h16;
    if (ends_with(path, "_rx.u_ctx.u_ram.u_cover_ecc")) return 8'h18;
    if (ends_with(path, "_rtab.u_ram.u_cover_ecc")) return 8'h19;
    if (ends_with(path, "_db.u_ctx_ram.u_cover_ecc")) return 8'h20;
    if (ends_with(path, "_db.u_ptr_ram.u_cover_ecc")) return 8'h20;
    if (ends_with(path, "_msg.u_cover_ecc_table")) return 8'h21;
    if (ends_with(path, "_job.u_reply.u_cover_ecc")) return 8'h22;
    if (ends_with(path, "_mbx.u_ctx.u_ram.u_cover_ecc")) return 8'h28;
    if (ends_with(path, "_ptr.u_head_rb_ram.u_cover_ecc")) return 8'h29;
    if (ends_with(path, "_ptr.u_head_look_ram.u_cover_ecc")) return 8'h29;
    if (ends_with(path, "_ptr.u_rtail_ram.u_cover_ecc")) return 8'h29;
    if (ends_with(path, "_ptr.u_ptail_ram.u_cover_ecc")) return 8'h29;
    if (ends_with(path, "_dedup.g_way[0].u_ram.u_cover_ecc")) return 8'h2A;
    if (ends_with(path, "_dedup.g_way[1].u_ram.u_cover_ecc")) return 8'h2B;
    if (ends_with(path, "_dedup.g_way[2].u_ram.u_cover_ecc")) return 8'h2C;
    if (ends_with(path, "_dedup.g_way[3].u_ram.u_cover_ecc")) return 8'h2D;
    if (ends_with(path, "_cq.u_ctx.u_ctx_ram.u_cover_ecc")) return 8'h30;
    if (ends_with(path, "_cq.u_ctx.u_head_ram.u_cover_ecc")) return 8'h31;
    if (ends_with(path, "_cq.u_ctx.u_head_rsv_ram.u_cover_ecc")) return 8'h32;
    if (ends_with(path, "_cq.u_ctx.u_tail_ram.u_cover_ecc")) return 8'h33;
    if (ends_with(path, "_cq.u_ctx.u_index_ram.u_cover_ecc")) return 8'h34;
    if (ends_with(path, "_cq.u_ctx.u_rsv_ram.u_cover_ecc")) return 8'h35;
    return 8'h00;
  endfunction

  string       path;
  logic  [7:0] code;

  initial begin
    path = $sformatf("%m");
    code = code_of(path);
  end

  // COVERGROUP
  covergroup cg_ecc_ram with function sample (logic [7:0] ram, logic two_bits);
    cp_ram: coverpoint ram {
      bins ram_01 = {8'h01};
      bins ram_08 = {8'h08};
      bins ram_09 = {8'h09};
      bins ram_0a = {8'h0A};
      bins ram_10 = {8'h10};
      bins ram_11 = {8'h11};
      bins ram_12 = {8'h12};
      bins ram_13 = {8'h13};
      bins ram_14 = {8'h14};
      bins ram_15 = {8'h15};
      bins ram_16 = {8'h16};
      bins ram_18 = {8'h18};
      bins ram_19 = {8'h19};
      bins ram_20 = {8'h20};
      bins ram_21 = {8'h21};
      bins ram_22 = {8'h22};
      bins ram_28 = {8'h28};
      bins ram_29 = {8'h29};
      bins ram_2a = {8'h2A};
      bins ram_2b = {8'h2B};
      bins ram_2c = {8'h2C};
      bins ram_2d = {8'h2D};
      bins ram_30 = {8'h30};
      bins ram_31 = {8'h31};
      bins ram_32 = {8'h32};
      bins ram_33 = {8'h33};
      bins ram_34 = {8'h34};
      bins ram_35 = {8'h35};
    }
    cp_bits: coverpoint two_bits {bins one = {1'b0}; bins two = {1'b1};}
    x_ram_bits: cross cp_ram, cp_bits;
  endgroup

  cg_ecc_ram cg = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && (i_corrected || i_uncorrectable)) begin
      cg.sample(code == 8'h21 && i_job ? 8'h22 : code, i_uncorrectable);
    end
  end

endmodule

bind kh_ram_ecc_1r1w kh_cover_ecc u_cover_ecc (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_corrected    (o_err_corrected),
    .i_uncorrectable(o_err_uncorrectable),
    .i_job          (1'b0)
);

bind kh_tx_msg kh_cover_ecc u_cover_ecc_table (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_corrected    (table_fixed),
    .i_uncorrectable(table_bad),
    .i_job          (32'(s1_entry_r) >= NUM_MSG)
);

// The kh_rel free list keeps its SECDED words inside kh_fifo_ram, with no wrapper
bind kh_rel_free kh_cover_ecc u_cover_ecc_free (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_corrected    (o_ecc_corrected),
    .i_uncorrectable(o_ecc_lost),
    .i_job          (1'b0)
);
