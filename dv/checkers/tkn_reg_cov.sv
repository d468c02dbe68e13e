// Register and ring cover points

module tkn_reg_cov #(
    parameter int JOBS_W = 6,
    parameter int IDX_W  = 12
) (
    clk,
    rst_n,
    psel,
    penable,
    pready,
    pslverr,
    m_axi_awid,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_rid,
    m_axi_rresp,
    m_axi_rvalid,
    m_axi_rready,
    reg_out_r_valid,
    out_reg_r_ready,
    reg_out_r_err,
    reg_out_b_valid,
    out_reg_b_ready,
    reg_out_b_err,
    reg_sfb_r_valid,
    sfb_reg_r_ready,
    reg_sfb_r_err,
    reg_sfb_b_valid,
    sfb_reg_b_ready,
    reg_sfb_b_err,
    ing_stream_err,
    enc_reg_host_err,
    jt_jobs,
    jq_halted,
    cq_halted,
    drain,
    busy,
    jq_head,
    jq_mask,
    cq_head,
    cq_resv,
    cq_tail,
    cq_mask
);

`include "tkn_defs.vh"

  // The rings' own accesses carry read ID 0 and write ID 4
  localparam logic [TKN_AXI_ID_W-1:0] FETCH_ID = 4'd0;
  localparam logic [TKN_AXI_ID_W-1:0] RECORD_ID = 4'd4;
  localparam int STATUS_LSB = TKN_C0_STATUS_LSB;
  localparam int FLAGS_LSB = TKN_C0_FLAGS_LSB;
  localparam int DECODER_LSB = TKN_C0_DECODER_LSB;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pready;
  input logic pslverr;
  input logic [TKN_AXI_ID_W-1:0] m_axi_awid;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [TKN_AXI_DATA_W-1:0] m_axi_wdata;
  input logic m_axi_wlast;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [TKN_AXI_ID_W-1:0] m_axi_bid;
  input logic [1:0] m_axi_bresp;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [TKN_AXI_ID_W-1:0] m_axi_rid;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic reg_out_r_valid;
  input logic out_reg_r_ready;
  input logic reg_out_r_err;
  input logic reg_out_b_valid;
  input logic out_reg_b_ready;
  input logic reg_out_b_err;
  input logic reg_sfb_r_valid;
  input logic sfb_reg_r_ready;
  input logic reg_sfb_r_err;
  input logic reg_sfb_b_valid;
  input logic sfb_reg_b_ready;
  input logic reg_sfb_b_err;
  input logic ing_stream_err;
  input logic enc_reg_host_err;
  input logic [JOBS_W-1:0] jt_jobs;
  input logic jq_halted;
  input logic cq_halted;
  input logic drain;
  input logic busy;
  input logic [IDX_W-1:0] jq_head;
  input logic [IDX_W-1:0] jq_mask;
  input logic [IDX_W-1:0] cq_head;
  input logic [IDX_W-1:0] cq_resv;
  input logic [IDX_W-1:0] cq_tail;
  input logic [IDX_W-1:0] cq_mask;

  // Find the first beat of each completion record write. W beats follow
  // the order of their bursts' addresses.
  logic aw_record[$];
  logic w_first;
  logic record_seen;
  logic [3:0] record_status;
  logic [TKN_FL_W-1:0] record_flags;
  logic [1:0] record_decoder;

  always @(posedge clk) begin
    record_seen <= 1'b0;
    if (!rst_n) begin
      aw_record.delete();
      w_first <= 1'b1;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_record.push_back(m_axi_awid == RECORD_ID);
      if (m_axi_wvalid && m_axi_wready && aw_record.size() != 0) begin
        if (w_first && aw_record[0]) begin
          record_seen <= 1'b1;
          record_status <= m_axi_wdata[STATUS_LSB+:4];
          record_flags <= m_axi_wdata[FLAGS_LSB+:TKN_FL_W];
          record_decoder <= m_axi_wdata[DECODER_LSB+:2];
        end
        w_first <= m_axi_wlast;
        if (m_axi_wlast) void'(aw_record.pop_front());
      end
    end
  end

  // Completion status, flags and decoder of the records written
  cov_status_clean :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_status == TKN_ST_CLEAN);

  cov_status_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_status == TKN_ST_CORRECTED);

  cov_status_recovered :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_status == TKN_ST_RECOVERED);

  cov_status_erased :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_status == TKN_ST_ERASED);

  cov_status_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_status == TKN_ST_UNCORR);

  cov_status_crc_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_seen && record_status == TKN_ST_CRC_MISMATCH);

  cov_flag_read_fail :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_flags[TKN_FL_READ_FAIL]);

  cov_flag_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_flags[TKN_FL_BUS_ERR]);

  cov_flag_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_flags[TKN_FL_INVALID]);

  cov_flag_unsupported :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_flags[TKN_FL_UNSUPPORTED]);

  cov_flag_stats_missing :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_seen && record_flags[TKN_FL_STATS_MISSING]);

  cov_decoder_none :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_decoder == TKN_DEC_NONE);

  cov_decoder_bf :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_decoder == TKN_DEC_BF);

  cov_decoder_lsd :
  cover property (@(posedge clk) disable iff (!rst_n) record_seen && record_decoder == TKN_DEC_LSD);

  // AXI error responses, one per kind of access
  cov_axi_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00 && m_axi_rid == FETCH_ID);

  cov_axi_record_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00 && m_axi_bid == RECORD_ID);

  cov_axi_reread_error :
  cover property (@(posedge clk) disable iff (!rst_n) reg_out_r_valid && out_reg_r_ready && reg_out_r_err);

  cov_axi_data_error :
  cover property (@(posedge clk) disable iff (!rst_n) reg_out_b_valid && out_reg_b_ready && reg_out_b_err);

  cov_axi_spill_error :
  cover property (@(posedge clk) disable iff (!rst_n) reg_sfb_b_valid && sfb_reg_b_ready && reg_sfb_b_err);

  cov_axi_readback_error :
  cover property (@(posedge clk) disable iff (!rst_n) reg_sfb_r_valid && sfb_reg_r_ready && reg_sfb_r_err);

  // Ring wrap and a completion ring with every entry reserved
  logic [IDX_W-1:0] jq_head_q;
  logic [IDX_W-1:0] cq_tail_q;
  always @(posedge clk) begin
    jq_head_q <= jq_head;
    cq_tail_q <= cq_tail;
  end

  cov_job_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      jq_mask != '0 && jq_head_q == jq_mask && jq_head == '0);

  cov_cpl_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      cq_mask != '0 && cq_tail_q == cq_mask && cq_tail == '0);

  cov_cpl_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      cq_mask != '0 && ((cq_resv - cq_head) & cq_mask) == cq_mask);

  // Ring and register events
  cov_jobs_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(jt_jobs) == TKN_JOBS);

  cov_job_ring_halted :
  cover property (@(posedge clk) disable iff (!rst_n) jq_halted);

  cov_cpl_ring_halted :
  cover property (@(posedge clk) disable iff (!rst_n) cq_halted);

  cov_drained :
  cover property (@(posedge clk) disable iff (!rst_n) drain && !busy);

  cov_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

  cov_irq_stream_error :
  cover property (@(posedge clk) disable iff (!rst_n) ing_stream_err);

  cov_irq_host_error :
  cover property (@(posedge clk) disable iff (!rst_n) enc_reg_host_err);

endmodule
