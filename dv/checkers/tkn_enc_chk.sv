// Write-path encoder checker

module tkn_enc_chk (
    clk,
    rst_n,
    s_host_tvalid,
    s_host_tready,
    s_host_tlast,
    m_wr_tvalid,
    m_wr_tready,
    m_wr_tdata,
    m_wr_tlast,
    m_wr_tid,
    rrs_enc_valid,
    enc_rrs_ready,
    enc_rrs_done_valid,
    enc_rrs_done_bad,
    enc_reg_host_err,
    last_info_end,
    par_ready,
    fold_start,
    fold_active
);

`include "tkn_defs.vh"

  localparam int WORDS = TKN_CW_BEATS;
  localparam int PAGES_HELD = 2;

  input logic clk;
  input logic rst_n;
  input logic s_host_tvalid;
  input logic s_host_tready;
  input logic s_host_tlast;
  input logic m_wr_tvalid;
  input logic m_wr_tready;
  input logic [15:0] m_wr_tdata;
  input logic m_wr_tlast;
  input logic [TKN_TAG_W-1:0] m_wr_tid;
  input logic rrs_enc_valid;
  input logic enc_rrs_ready;
  input logic enc_rrs_done_valid;
  input logic [TKN_MASK_W-1:0] enc_rrs_done_bad;
  input logic enc_reg_host_err;
  input logic last_info_end;
  input logic par_ready;
  input logic fold_start;
  input logic fold_active;

  logic wr_fire;
  logic page_fire;
  logic host_fire;
  int beat;
  int cw;
  int pages;
  int host_errs;
  int host_sector_ends;
  logic [TKN_TAG_W-1:0] cw_tid;
  logic page_last_beat;

  assign wr_fire = m_wr_tvalid && m_wr_tready;
  assign page_fire = rrs_enc_valid && enc_rrs_ready;
  assign host_fire = s_host_tvalid && s_host_tready;

  // Beats of the codeword, codewords of the page, pages taken and not reported
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= 0;
      cw <= 0;
      pages <= 0;
      cw_tid <= '0;
      page_last_beat <= 1'b0;
      host_errs <= 0;
      host_sector_ends <= 0;
    end else begin
      page_last_beat <= wr_fire && m_wr_tlast && cw == TKN_CWS - 1;
      if (wr_fire) begin
        if (beat == 0) cw_tid <= m_wr_tid;
        if (m_wr_tlast) begin
          beat <= 0;
          cw <= (cw == TKN_CWS - 1) ? 0 : cw + 1;
        end else begin
          beat <= beat + 1;
        end
      end
      pages <= pages + int'(page_fire) - int'(enc_rrs_done_valid);
      host_errs <= host_errs + int'(enc_reg_host_err);
      host_sector_ends <= host_sector_ends + int'(host_fire && s_host_tlast);
    end
  end

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Nothing is accepted or offered in reset
  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !s_host_tready && !m_wr_tvalid && !enc_rrs_ready && !enc_rrs_done_valid && !enc_reg_host_err)
  else $error("tkn_enc_chk: port open in reset");

  // The channel stream holds its beat until it is taken
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wr_tvalid && !m_wr_tready |=> m_wr_tvalid && $stable({m_wr_tdata, m_wr_tlast, m_wr_tid}))
  else $error("tkn_enc_chk: write beat dropped or changed before it was taken");

  // TLAST exactly on beat 1,159, one tag per codeword
  a_wr_last :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> m_wr_tlast == (beat == WORDS - 1))
  else $error("tkn_enc_chk: TLAST on beat %0d", beat);

  a_wr_tid :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire && beat != 0 |-> m_wr_tid == cw_tid)
  else $error("tkn_enc_chk: tag changed inside a codeword");

  // No beat leaves without an accepted page
  a_wr_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_tvalid |-> pages != 0)
  else $error("tkn_enc_chk: write beat without a page");

  // A page is reported in the cycle after the last beat of its codeword 7
  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) enc_rrs_done_valid == page_last_beat)
  else $error("tkn_enc_chk: page end report not in the cycle after the page's last beat");

  a_done_page :
  assert property (@(posedge clk) disable iff (!rst_n) enc_rrs_done_valid |-> pages != 0)
  else $error("tkn_enc_chk: page end report without a page");

  a_pages_held :
  assert property (@(posedge clk) disable iff (!rst_n) pages <= PAGES_HELD)
  else $error("tkn_enc_chk: more than %0d pages held", PAGES_HELD);

  // Host errors never outnumber the sectors ended on the host stream
  a_host_err_count :
  assert property (@(posedge clk) disable iff (!rst_n) host_errs <= host_sector_ends + 1)
  else $error("tkn_enc_chk: more host errors than sectors");

  // The parity is ready when the last information column leaves, so the
  // parity follows without a gap
  a_parity_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) last_info_end |-> par_ready)
  else $error("tkn_enc_chk: parity not ready after the last information column");

  // Each column's edges are folded before the next column arrives
  a_fold_once :
  assert property (@(posedge clk) disable iff (!rst_n) fold_start |-> !fold_active)
  else $error("tkn_enc_chk: column fold started while the previous one runs");

  c_bad_page :
  cover property (@(posedge clk) disable iff (!rst_n) enc_rrs_done_valid && enc_rrs_done_bad != '0);

  c_wr_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_wr_tvalid && !m_wr_tready);

  c_host_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_host_tvalid && !s_host_tready);

endmodule

bind tkn_enc tkn_enc_chk u_enc_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_host_tvalid     (s_host_tvalid),
    .s_host_tready     (s_host_tready),
    .s_host_tlast      (s_host_tlast),
    .m_wr_tvalid       (m_wr_tvalid),
    .m_wr_tready       (m_wr_tready),
    .m_wr_tdata        (m_wr_tdata),
    .m_wr_tlast        (m_wr_tlast),
    .m_wr_tid          (m_wr_tid),
    .rrs_enc_valid     (rrs_enc_valid),
    .enc_rrs_ready     (enc_rrs_ready),
    .enc_rrs_done_valid(enc_rrs_done_valid),
    .enc_rrs_done_bad  (enc_rrs_done_bad),
    .enc_reg_host_err  (enc_reg_host_err),
    .last_info_end     (enc_col_end && enc_col_index_q == LAST_INFO_COL),
    .par_ready         (enc_par_ready),
    .fold_start        (enc_load_info),
    .fold_active       (u_par.enc_fold_active_q)
);
