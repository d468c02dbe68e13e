// Finished job after reset

module tkn_ing_fin_prop (
    clk,
    rst_n,
    s_rd_tvalid,
    s_rd_tdata,
    s_rd_tlast,
    s_rd_tid,
    s_rd_tuser,
    rrs_ing_tag_valid,
    rrs_ing_tag_job,
    rrs_ing_tag_mask,
    rrs_ing_tag_dlv,
    rrs_ing_tag_code,
    rrs_ing_tag_sense,
    rrs_ing_tag_pair,
    jt_ing_row,
    reg_erase_thr,
    cbm_ing_grant
);

  `include "tkn_defs.vh"

  localparam integer WORD_W = 16;

  input wire clk;
  input wire rst_n;
  input wire s_rd_tvalid;
  input wire [WORD_W-1:0] s_rd_tdata;
  input wire s_rd_tlast;
  input wire [TKN_TAG_W-1:0] s_rd_tid;
  input wire [TKN_CW_W-1:0] s_rd_tuser;
  input wire rrs_ing_tag_valid;
  input wire [TKN_JOB_W-1:0] rrs_ing_tag_job;
  input wire [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  input wire [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  input wire [TKN_CODE_W-1:0] rrs_ing_tag_code;
  input wire [1:0] rrs_ing_tag_sense;
  input wire [TKN_PAIR_W-1:0] rrs_ing_tag_pair;
  input wire [TKN_ROW_W-1:0] jt_ing_row;
  input wire [TKN_ONES_W-1:0] reg_erase_thr;
  input wire cbm_ing_grant;

  wire done_valid;
  wire [TKN_JOB_W-1:0] done_job;
  wire fin_load;
  reg started = 1'b0;
  reg fin_loaded;
  reg [TKN_JOB_W-1:0] fin_job_last;

  tkn_ing u_ing (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_rd_tvalid        (s_rd_tvalid),
      .s_rd_tready        (),
      .s_rd_tdata         (s_rd_tdata),
      .s_rd_tlast         (s_rd_tlast),
      .s_rd_tid           (s_rd_tid),
      .s_rd_tuser         (s_rd_tuser),
      .ing_rrs_tag        (),
      .rrs_ing_tag_valid  (rrs_ing_tag_valid),
      .rrs_ing_tag_job    (rrs_ing_tag_job),
      .rrs_ing_tag_mask   (rrs_ing_tag_mask),
      .rrs_ing_tag_dlv    (rrs_ing_tag_dlv),
      .rrs_ing_tag_code   (rrs_ing_tag_code),
      .rrs_ing_tag_sense  (rrs_ing_tag_sense),
      .rrs_ing_tag_pair   (rrs_ing_tag_pair),
      .ing_rrs_dlv_valid  (),
      .ing_rrs_dlv_tag    (),
      .ing_rrs_dlv_cw     (),
      .ing_jt_id          (),
      .jt_ing_row         (jt_ing_row),
      .reg_erase_thr      (reg_erase_thr),
      .ing_cbm_req        (),
      .cbm_ing_grant      (cbm_ing_grant),
      .ing_cbm_wr_en      (),
      .ing_cbm_wr_col     (),
      .ing_cbm_wr_data    (),
      .ing_cbm_done_valid (done_valid),
      .ing_cbm_done_kind  (),
      .ing_cbm_done_job   (done_job),
      .ing_cbm_done_cw    (),
      .ing_cbm_done_tag   (),
      .ing_cbm_done_code  (),
      .ing_cbm_done_weight(),
      .ing_cbm_done_ones  (),
      .ing_bfd_syn        (),
      .ing_sfb_start      (),
      .ing_sfb_pair       (),
      .ing_sfb_col_valid  (),
      .ing_sfb_col        (),
      .ing_sfb_col_data   (),
      .ing_sfb_end        (),
      .ing_sfb_end_good   (),
      .ing_reg_busy       (),
      .ing_stream_err     ()
  );

  // Start from a reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Track the hard codeword ends since the last reset and the job each one
  // carried, independently of the register under test
  assign fin_load = u_ing.ing_valid_s1 && u_ing.ing_end_s1 && u_ing.ing_good_s1 && !u_ing.ing_soft_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_loaded <= 1'b0;
    end else if (fin_load) begin
      fin_loaded <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fin_load) begin
      fin_job_last <= u_ing.ing_job_q;
    end
  end

  // Check that the finished job is handed over only after a codeword end has
  // loaded it since reset, and then carries that end's job. The reset value
  // of ing_fin_job_q therefore never reaches ing_cbm_done_job under its
  // valid.
  always @(*) begin
    if (started) begin
      assert (!done_valid || fin_loaded);
      assert (!done_valid || done_job == fin_job_last);
    end
  end

  // Check the facts that make the check inductive
  always @(*) begin
    if (started) begin
      assert (!u_ing.ing_fin_q || fin_loaded);
      assert (!fin_loaded || u_ing.ing_fin_job_q == fin_job_last);
    end
  end

endmodule
