// Top-level cover points

module tkn_top_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        m_axi_rlast,
    input logic        s_rd_tvalid,
    input logic        s_rd_tready,
    input logic        s_rd_tlast,
    input logic [ 4:0] s_rd_tid,
    input logic [ 2:0] s_rd_tuser,
    input logic        m_req_valid,
    input logic        m_req_ready,
    input logic [ 4:0] m_req_tag,
    input logic [ 1:0] m_req_op,
    input logic [ 7:0] m_req_mask,
    input logic        s_rsp_valid,
    input logic        s_rsp_ready,
    input logic [ 4:0] s_rsp_tag,
    input logic        s_host_tvalid,
    input logic        s_host_tready,
    input logic        s_host_tlast,
    input logic        m_wr_tvalid,
    input logic        m_wr_tready,
    input logic        m_wr_tlast,
    input logic        cbm_lsd_start,
    input logic        lsd_cbm_done
);

  localparam int CW_LAST_BEAT = 1159;
  localparam int TAGS = 32;
  localparam logic [1:0] OP_READ = 2'd0;

  wire rd_fire = s_rd_tvalid && s_rd_tready;
  wire req_fire = m_req_valid && m_req_ready;
  wire rsp_fire = s_rsp_valid && s_rsp_ready;
  wire host_fire = s_host_tvalid && s_host_tready;
  wire wr_fire = m_wr_tvalid && m_wr_tready;

  // Skip the first edges, where the flops hold random initial values
  logic [1:0] settled = 2'b00;
  logic rst_q;
  logic rst_qq;
  always @(posedge clk) begin
    settled <= {settled[0], 1'b1};
    rst_q <= rst_n;
    rst_qq <= rst_q;
  end

  // Track open requests and their delivered codewords, as the channel sees them
  logic [TAGS-1:0] tag_open;
  logic [TAGS-1:0] tag_read;
  logic [7:0] tag_mask[TAGS];
  logic [7:0] tag_dlv[TAGS];
  logic [10:0] rd_beat;
  logic [4:0] rd_tag;
  logic [2:0] rd_index;
  logic rd_start_bad;
  logic stream_unknown_tag;
  logic stream_not_in_mask;
  logic stream_repeat;
  logic stream_short;
  logic stream_long;

  always @(posedge clk) begin
    stream_unknown_tag <= 1'b0;
    stream_not_in_mask <= 1'b0;
    stream_repeat <= 1'b0;
    stream_short <= 1'b0;
    stream_long <= 1'b0;
    if (!rst_n) begin
      tag_open <= '0;
      tag_read <= '0;
      rd_beat <= '0;
      rd_start_bad <= 1'b0;
    end else begin
      if (rsp_fire) tag_open[s_rsp_tag] <= 1'b0;
      if (req_fire) begin
        tag_open[m_req_tag] <= 1'b1;
        tag_read[m_req_tag] <= (m_req_op == OP_READ);
        tag_mask[m_req_tag] <= m_req_mask;
        tag_dlv[m_req_tag]  <= '0;
      end

      // Classify each codeword at its first beat and its end
      if (rd_fire) begin
        if (rd_beat == '0) begin
          rd_tag <= s_rd_tid;
          rd_index <= s_rd_tuser;
          stream_unknown_tag <= !(tag_open[s_rd_tid] && tag_read[s_rd_tid]);
          stream_not_in_mask <= tag_open[s_rd_tid] && tag_read[s_rd_tid] && !tag_mask[s_rd_tid][s_rd_tuser];
          stream_repeat <= tag_open[s_rd_tid] && tag_read[s_rd_tid] && tag_mask[s_rd_tid][s_rd_tuser] &&
              tag_dlv[s_rd_tid][s_rd_tuser];
          rd_start_bad <= !(tag_open[s_rd_tid] && tag_read[s_rd_tid] && tag_mask[s_rd_tid][s_rd_tuser] &&
              !tag_dlv[s_rd_tid][s_rd_tuser]);
        end
        if (s_rd_tlast) begin
          rd_beat <= '0;
          stream_short <= (rd_beat < 11'(CW_LAST_BEAT));
          if (rd_beat == 11'(CW_LAST_BEAT) && !rd_start_bad) tag_dlv[rd_tag][rd_index] <= 1'b1;
        end else begin
          rd_beat <= rd_beat + 11'd1;
          stream_long <= (rd_beat == 11'(CW_LAST_BEAT));
        end
      end
    end
  end

  // Count open bursts and the beats of the streams in progress
  int axi_writes;
  int axi_reads;
  logic [8:0] host_beat;
  logic [10:0] wr_beat;
  logic soft_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_writes <= 0;
      axi_reads <= 0;
      host_beat <= '0;
      wr_beat <= '0;
      soft_busy <= 1'b0;
    end else begin
      axi_writes <= axi_writes + int'(m_axi_awvalid && m_axi_awready) - int'(m_axi_bvalid && m_axi_bready);
      axi_reads <= axi_reads + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      if (host_fire) host_beat <= s_host_tlast ? '0 : host_beat + 9'd1;
      if (wr_fire) wr_beat <= m_wr_tlast ? '0 : wr_beat + 11'd1;
      if (cbm_lsd_start) soft_busy <= 1'b1;
      else if (lsd_cbm_done) soft_busy <= 1'b0;
    end
  end

  // Stream errors
  cov_stream_unknown_tag :
  cover property (@(posedge clk) disable iff (!rst_n) stream_unknown_tag);

  cov_stream_not_in_mask :
  cover property (@(posedge clk) disable iff (!rst_n) stream_not_in_mask);

  cov_stream_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) stream_repeat);

  cov_stream_short :
  cover property (@(posedge clk) disable iff (!rst_n) stream_short);

  cov_stream_long :
  cover property (@(posedge clk) disable iff (!rst_n) stream_long);

  // Reset in mid-traffic, seen at the first edge in reset
  wire reset_edge = settled[1] && !rst_n && rst_q;

  cov_reset_read_stream :
  cover property (@(posedge clk) reset_edge && rd_beat != '0);

  cov_reset_request :
  cover property (@(posedge clk) reset_edge && tag_open != '0);

  cov_reset_axi_write :
  cover property (@(posedge clk) reset_edge && axi_writes > 0);

  cov_reset_axi_read :
  cover property (@(posedge clk) reset_edge && axi_reads > 0);

  cov_reset_host_stream :
  cover property (@(posedge clk) reset_edge && host_beat != '0);

  cov_reset_write_stream :
  cover property (@(posedge clk) reset_edge && wr_beat != '0);

  cov_reset_soft_decode :
  cover property (@(posedge clk) reset_edge && soft_busy);

  cov_reset_apb :
  cover property (@(posedge clk) reset_edge && psel);

  // Transfers offered in the first cycle after reset, seen at the first or
  // the second edge after rst_n rises. No response can be offered then,
  // because reset leaves no request open.
  wire release_edges = settled[1] && rst_n && !(rst_q && rst_qq);

  cov_reset_first_apb :
  cover property (@(posedge clk) release_edges && psel);

  cov_reset_first_read_stream :
  cover property (@(posedge clk) release_edges && s_rd_tvalid);

  cov_reset_first_host_stream :
  cover property (@(posedge clk) release_edges && s_host_tvalid);

endmodule
