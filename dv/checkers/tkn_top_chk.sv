// Top-level port protocol checker

module tkn_top_chk #(
    parameter int TKN_ADDR_W = 40
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  irq,
    input logic [          11:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic [           3:0] m_axi_awid,
    input logic [TKN_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_awlock,
    input logic [           3:0] m_axi_awqos,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [          63:0] m_axi_wdata,
    input logic [           7:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [           3:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [           3:0] m_axi_arid,
    input logic [TKN_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_arlock,
    input logic [           3:0] m_axi_arqos,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [           3:0] m_axi_rid,
    input logic [          63:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic                  s_rd_tvalid,
    input logic                  s_rd_tready,
    input logic [          15:0] s_rd_tdata,
    input logic                  s_rd_tlast,
    input logic [           4:0] s_rd_tid,
    input logic [           2:0] s_rd_tuser,
    input logic                  m_req_valid,
    input logic                  m_req_ready,
    input logic [           4:0] m_req_tag,
    input logic [           1:0] m_req_op,
    input logic [           2:0] m_req_die,
    input logic [          23:0] m_req_row,
    input logic [           1:0] m_req_ptype,
    input logic [          55:0] m_req_offsets,
    input logic [           1:0] m_req_sense,
    input logic [           7:0] m_req_mask,
    input logic                  s_rsp_valid,
    input logic                  s_rsp_ready,
    input logic [           4:0] s_rsp_tag,
    input logic                  s_rsp_fail,
    input logic                  s_host_tvalid,
    input logic                  s_host_tready,
    input logic [          63:0] s_host_tdata,
    input logic                  s_host_tlast,
    input logic                  m_wr_tvalid,
    input logic                  m_wr_tready,
    input logic [          15:0] m_wr_tdata,
    input logic                  m_wr_tlast,
    input logic [           4:0] m_wr_tid,
    input logic [           2:0] cbm_sws_owner,
    input logic                  rrs_cbm_sws_valid,
    input logic                  cbm_rrs_sws_ready,
    input logic                  sfb_lsd_app_rd_en,
    input logic                  sfb_lsd_app_wr_en,
    input logic                  cbm_lsd_start,
    input logic                  lsd_cbm_done,
    input logic                  cbm_lsd_rd_en,
    input logic                  ing_sfb_start,
    input logic                  ing_sfb_col_valid,
    input logic                  ing_sfb_end,
    input logic                  ing_sfb_end_good,
    input logic                  ing_cbm_wr_en
);

  localparam int BURST_MAX = 16;

  // Count the first two edges after reset release, when no port may open
  logic released;
  logic released_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
      released_late <= 1'b0;
    end else begin
      released <= 1'b1;
      released_late <= released;
    end
  end

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  wire any_valid = m_axi_awvalid | m_axi_wvalid | m_axi_arvalid | m_req_valid | m_wr_tvalid;
  wire any_ready = m_axi_bready | m_axi_rready | s_rd_tready | s_rsp_ready | s_host_tready | pready;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire req_fire = m_req_valid && m_req_ready;
  wire rsp_fire = s_rsp_valid && s_rsp_ready;

  // Burst bookkeeping for WLAST, RLAST and orphan responses
  int unsigned aw_beats[$];
  int unsigned aw_ids[$];
  int unsigned w_bursts[$];
  int unsigned w_count;
  int unsigned writes_done[16];
  int unsigned ar_beats[16][$];
  int unsigned r_count[16];
  logic wlast_bad;
  logic w_overrun;
  logic b_orphan;
  logic r_orphan;
  logic rlast_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_beats.delete();
      aw_ids.delete();
      w_bursts.delete();
      w_count = 0;
      for (int i = 0; i < 16; i++) begin
        writes_done[i] = 0;
        ar_beats[i].delete();
        r_count[i] = 0;
      end
      wlast_bad <= 1'b0;
      w_overrun <= 1'b0;
      b_orphan  <= 1'b0;
      r_orphan  <= 1'b0;
      rlast_bad <= 1'b0;
    end else begin
      logic wlast_seen_bad;
      logic orphan_b;
      logic orphan_r;
      logic bad_rlast;
      wlast_seen_bad = 1'b0;
      orphan_b = 1'b0;
      orphan_r = 1'b0;
      bad_rlast = 1'b0;

      // Check responses against earlier requests
      if (b_fire) begin
        if (writes_done[m_axi_bid] == 0) orphan_b = 1'b1;
        else writes_done[m_axi_bid]--;
      end
      if (r_fire) begin
        if (ar_beats[m_axi_rid].size() == 0) begin
          orphan_r = 1'b1;
        end else begin
          r_count[m_axi_rid]++;
          if (m_axi_rlast != (r_count[m_axi_rid] == ar_beats[m_axi_rid][0])) bad_rlast = 1'b1;
          if (m_axi_rlast || r_count[m_axi_rid] == ar_beats[m_axi_rid][0]) begin
            void'(ar_beats[m_axi_rid].pop_front());
            r_count[m_axi_rid] = 0;
          end
        end
      end

      // Record requests
      if (ar_fire) ar_beats[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
      if (aw_fire) begin
        aw_beats.push_back(int'(m_axi_awlen) + 1);
        aw_ids.push_back(int'(m_axi_awid));
      end
      if (w_fire) begin
        w_count++;
        if (m_axi_wlast) begin
          w_bursts.push_back(w_count);
          w_count = 0;
        end
      end

      // Pair write data with write addresses in order
      while (aw_beats.size() != 0 && w_bursts.size() != 0) begin
        if (aw_beats[0] != w_bursts[0]) wlast_seen_bad = 1'b1;
        writes_done[aw_ids[0]]++;
        void'(aw_beats.pop_front());
        void'(aw_ids.pop_front());
        void'(w_bursts.pop_front());
      end

      wlast_bad <= wlast_seen_bad;
      w_overrun <= w_count > BURST_MAX;
      b_orphan  <= orphan_b;
      r_orphan  <= orphan_r;
      rlast_bad <= bad_rlast;
    end
  end

  // Track request tags until their responses
  logic [31:0] tags_out;
  logic [31:0] program_tags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_out <= '0;
      program_tags <= '0;
    end else begin
      logic [31:0] tags_next;
      logic [31:0] programs_next;
      tags_next = tags_out;
      programs_next = program_tags;
      if (rsp_fire) begin
        tags_next[s_rsp_tag] = 1'b0;
        programs_next[s_rsp_tag] = 1'b0;
      end
      if (req_fire) begin
        tags_next[m_req_tag] = 1'b1;
        programs_next[m_req_tag] = m_req_op == 2'd1;
      end
      tags_out <= tags_next;
      program_tags <= programs_next;
    end
  end

  // No transfer in reset or on the first two edges after it
  a_quiet_in_reset :
  assert property (@(posedge clk) started && !released_late |-> !any_valid && !any_ready)
  else
    $error(
        "valid or ready high in reset or on the first two edges after it: valids %b readys %b",
        {
          m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_req_valid, m_wr_tvalid
        },
        {
          m_axi_bready, m_axi_rready, s_rd_tready, s_rsp_ready, s_host_tready, pready
        }
    );

  // AXI write address
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
       m_axi_awprot, m_axi_awlock, m_axi_awqos}
  ))
  else $error("AW changed or dropped while waiting for AWREADY");

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd3 && m_axi_awburst == 2'd1 &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && !m_axi_awlock && m_axi_awqos == 4'd0)
  else $error("AW size, burst, cache, prot, lock or qos not as specified");

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8'(BURST_MAX) && m_axi_awaddr[2:0] == 3'd0 &&
      {1'b0, m_axi_awaddr[11:0]} + 13'((int'(m_axi_awlen) + 1) * 8) <= 13'd4096)
  else
    $error(
        "AW burst longer than 16 beats, unaligned or crossing 4 KB: addr 0x%0h len %0d",
        m_axi_awaddr,
        m_axi_awlen
    );

  // AXI write data
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W changed or dropped while waiting for WREADY");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 8'hFF)
  else $error("WSTRB is not 8'hFF");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_bad && !w_overrun)
  else $error("WLAST not on the last beat of its burst");

  // AXI write response
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else $error("B changed or dropped while waiting for BREADY");

  a_b_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) !b_orphan)
  else $error("write response without an outstanding write");

  // AXI read address and data
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
       m_axi_arprot, m_axi_arlock, m_axi_arqos}
  ))
  else $error("AR changed or dropped while waiting for ARREADY");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd3 && m_axi_arburst == 2'd1 &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && !m_axi_arlock && m_axi_arqos == 4'd0)
  else $error("AR size, burst, cache, prot, lock or qos not as specified");

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < 8'(BURST_MAX) && m_axi_araddr[2:0] == 3'd0 &&
      {1'b0, m_axi_araddr[11:0]} + 13'((int'(m_axi_arlen) + 1) * 8) <= 13'd4096)
  else
    $error(
        "AR burst longer than 16 beats, unaligned or crossing 4 KB: addr 0x%0h len %0d",
        m_axi_araddr,
        m_axi_arlen
    );

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else $error("R changed or dropped while waiting for RREADY");

  a_r_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) !r_orphan && !rlast_bad)
  else $error("read data without an outstanding read, or RLAST on the wrong beat");

  // APB
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("APB setup phase not followed by its access phase");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("APB access changed while PREADY low");

  // Registers of tkn_reg answer with no wait state, the learned sets and the
  // counters with two, and a retry shadow write waits for a pending commit
  wire [11:0] apb_offset = {paddr[11:2], 2'b00};
  wire apb_remote = (apb_offset >= 12'h2C0 && apb_offset < 12'h338) ||
      (apb_offset >= 12'h380 && apb_offset < 12'h3C0);
  wire apb_retry_write = pwrite && apb_offset >= 12'h100 && apb_offset < 12'h180;

  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      released_late && psel && !penable && !apb_remote && !apb_retry_write |=> pready)
  else $error("PREADY low in the access phase of a register without wait states");

  a_apb_remote_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      released_late && psel && !penable && apb_remote |=> !pready ##1 !pready ##1 pready)
  else $error("remote register access without exactly two wait states");

  // Channel read stream
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_tvalid && !s_rd_tready |=> s_rd_tvalid && $stable(
      {s_rd_tdata, s_rd_tlast, s_rd_tid, s_rd_tuser}
  ))
  else $error("read stream changed or dropped while waiting for TREADY");

  // Request and response ports
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      {m_req_tag, m_req_op, m_req_die, m_req_row, m_req_ptype, m_req_offsets, m_req_sense,
       m_req_mask}
  ))
  else $error("request changed or dropped while waiting for ready");

  a_req_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid |-> (m_req_op == 2'd0 && m_req_sense != 2'd2 && m_req_sense != 2'd3 &&
      m_req_mask != 8'd0) || (m_req_op == 2'd1 && m_req_sense == 2'd2 && m_req_mask == 8'hFF &&
      m_req_offsets == 56'd0))
  else $error("request with op %0d sense %0d mask 0x%02h", m_req_op, m_req_sense, m_req_mask);

  a_req_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire |-> !tags_out[m_req_tag] || (rsp_fire && s_rsp_tag == m_req_tag))
  else $error("request tag %0d reused while outstanding", m_req_tag);

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_valid && !s_rsp_ready |=> s_rsp_valid && $stable(
      {s_rsp_tag, s_rsp_fail}
  ))
  else $error("response changed or dropped while waiting for ready");

  a_rsp_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> tags_out[s_rsp_tag])
  else $error("response for tag %0d, which is not outstanding", s_rsp_tag);

  // Host and channel write streams
  a_host_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_host_tvalid && !s_host_tready |=> s_host_tvalid && $stable(
      {s_host_tdata, s_host_tlast}
  ))
  else $error("host stream changed or dropped while waiting for TREADY");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wr_tvalid && !m_wr_tready |=> m_wr_tvalid && $stable(
      {m_wr_tdata, m_wr_tlast, m_wr_tid}
  ))
  else $error("write stream changed or dropped while waiting for TREADY");

  a_wr_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_tvalid |-> program_tags[m_wr_tid])
  else $error("write stream tag %0d has no outstanding program request", m_wr_tid);

  // Soft working set: one owner at a time, and every port used only by it
  localparam logic [2:0] SWS_FREE = 3'd0;
  localparam logic [2:0] SWS_BUILD = 3'd1;
  localparam logic [2:0] SWS_DECODE = 3'd2;
  localparam logic [2:0] SWS_OUTPUT = 3'd3;
  localparam logic [2:0] SWS_READBACK = 3'd4;

  a_sws_owner :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_sws_owner <= SWS_READBACK)
  else $error("soft working set owner %0d undefined", cbm_sws_owner);

  a_sws_builder_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sfb_lsd_app_rd_en || sfb_lsd_app_wr_en) |->
          (cbm_sws_owner == SWS_BUILD || cbm_sws_owner == SWS_READBACK))
  else $error("builder port used while the working set is owned by %0d", cbm_sws_owner);

  a_sws_decoder :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cbm_lsd_start || lsd_cbm_done) |-> cbm_sws_owner == SWS_DECODE)
  else $error("layered decoder active while the working set is owned by %0d", cbm_sws_owner);

  a_sws_output_port :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_lsd_rd_en |-> cbm_sws_owner == SWS_OUTPUT)
  else $error("output read the working set while it is owned by %0d", cbm_sws_owner);

  a_sws_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrs_cbm_sws_valid && cbm_rrs_sws_ready |-> cbm_sws_owner == SWS_FREE)
  else $error("working set granted while owned by %0d", cbm_sws_owner);

  // Soft reads go out, and their data arrives, only while their codeword
  // holds the working set, so soft data can always be taken
  a_soft_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_op == 2'd0 && m_req_sense == 2'd1 |-> cbm_sws_owner == SWS_BUILD)
  else $error("soft read requested while the working set is owned by %0d", cbm_sws_owner);

  a_soft_data_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ing_sfb_start || ing_sfb_col_valid || ing_sfb_end) |-> cbm_sws_owner == SWS_BUILD)
  else $error("soft data forwarded while the working set is owned by %0d", cbm_sws_owner);

  // Soft data never lands in a hard slot; ingest checks that no slot is taken for it
  a_soft_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ing_sfb_col_valid |-> !ing_cbm_wr_en)
  else $error("hard slot written with a soft column");

  c_sws_decode :
  cover property (@(posedge clk) disable iff (!rst_n) lsd_cbm_done);

  c_soft_cut :
  cover property (@(posedge clk) disable iff (!rst_n) ing_sfb_end && !ing_sfb_end_good);

endmodule

bind tkn_top tkn_top_chk #(.TKN_ADDR_W(TKN_ADDR_W)) u_tkn_top_chk (.*);
