// Checker bindings of the shared modules

bind tkn_fifo tkn_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind tkn_ram_1r1w tkn_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind tkn_ram_1p tkn_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (en && we),
    .wr_addr(addr),
    .rd_en  (en && !we),
    .rd_addr(addr)
);

bind tkn_rst_sync tkn_rst_sync_chk u_rst_sync_chk (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);

bind tkn_rrs_req tkn_rrs_req_chk #(
    .TAGS    (TAGS),
    .TAG_W   (TAG_W),
    .REC_N   (2),
    .FIELDS_W(2 + TKN_DIE_W + TKN_ROW_W + TKN_PTYPE_W + TKN_OFFSETS_W + 2 + TKN_MASK_W + TKN_JOB_W),
    .MASK_W  (TKN_MASK_W),
    .CW_W    (TKN_CW_W),
    .FILL_W  (TKN_BATCH_FILL_W),
    .HOLD    (TKN_BATCH_HOLD)
) u_rrs_req_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rrs_tag_valid     (rrs_tag_valid),
    .rrs_tag_free      (rrs_tag_free),
    .rrs_issue         (rrs_issue),
    .rrs_issue_rec     (rrs_issue_rec),
    .rrs_rec_valid     ({soft_req_valid, rec_valid}),
    .base_grant        (base_grant),
    .base_valid        (base_valid),
    .ctx_req_grant     (rec_grant),
    .soft_req_ready    (soft_req_ready),
    .rrs_req_slot_open (rrs_req_slot_open),
    .rrs_tag_free_found(rrs_tag_free_found),
    .m_req_valid       (m_req_valid),
    .m_req_ready       (m_req_ready),
    .m_req_tag         (m_req_tag),
    .m_req_fields      ({
      m_req_op, m_req_die, m_req_row, m_req_ptype, m_req_offsets, m_req_sense, m_req_mask, req_job
    }),
    .rsp_valid_s1      (rsp_valid_s1),
    .rsp_tag_s1        (rsp_tag_s1),
    .ing_rrs_tag       (ing_rrs_tag),
    .rrs_ing_tag_valid (rrs_ing_tag_valid),
    .s_rsp_valid       (s_rsp_valid),
    .s_rsp_ready       (s_rsp_ready),
    .s_rsp_tag         (s_rsp_tag),
    .s_rsp_fail        (s_rsp_fail),
    .rsp_stall         (rsp_stall),
    .bat_fill_next     (bat_fill_next),
    .rrs_tag_repeat    (rrs_tag_repeat),
    .rrs_tag_mask      (rrs_tag_mask),
    .rrs_tag_dlv       (rrs_tag_dlv),
    .ing_rrs_dlv_valid (ing_rrs_dlv_valid),
    .ing_rrs_dlv_tag   (ing_rrs_dlv_tag),
    .ing_rrs_dlv_cw    (ing_rrs_dlv_cw)
);

bind tkn_rrs_cpl tkn_rrs_cpl_chk #(
    .SRC_N(SRC_N),
    .CPL_W(CPL_W)
) u_rrs_cpl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .src_valid        (src_valid),
    .src_take         (src_take),
    .src_record       (src_record),
    .rrs_reg_cpl_valid(rrs_reg_cpl_valid),
    .reg_rrs_cpl_ready(reg_rrs_cpl_ready),
    .presented        ({
      rrs_reg_cpl_job,
      rrs_reg_cpl_cw,
      rrs_reg_cpl_status,
      rrs_reg_cpl_flags,
      rrs_reg_cpl_decoder,
      rrs_reg_cpl_corr,
      rrs_reg_cpl_iters,
      rrs_reg_cpl_reads,
      rrs_reg_cpl_code,
      rrs_reg_cpl_offsets
    })
);

bind tkn_rrs_eng tkn_rrs_turn_chk #(
    .REQS (REQ_N),
    .REQ_W(RRS_REQ_W)
) u_rrs_turn_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .rr_cand    (rrs_rr_cand),
    .rsv_cand   (rrs_rsv_cand),
    .alloc_go   (rrs_alloc_go),
    .alloc_valid(alloc_valid),
    .pick_go    (rrs_pick_go),
    .pick       (rrs_pick),
    .rsv_go     (rrs_rsv_go),
    .rsv        (rrs_rsv),
    .rsv_live   (rrs_rsv_live),
    .cpl_busy   (rrs_cpl_busy),
    .valid_s2   (rrs_valid_s2),
    .src_s2     (rrs_src_s2),
    .cpl_valid  (cpl_valid),
    .cpl_push   (cpl_push),
    .cpl_take   (cpl_take)
);
