// Takin-ECC top-level testbench

module tkn_tb #(
    parameter int TKN_SOFT = 1,
    parameter int TKN_RLT = 1,
    parameter int TKN_ADDR_W = 40
);
  import tkn_tb_pkg::*;

  // Clock, reset, interrupt and APB
  logic clk = 1'b0;

  always #6.25 clk = ~clk;

  tkn_tb_if u_bus (.clk(clk));

  // Other block ports
  logic [3:0] m_axi_awid;
  logic [TKN_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awlock;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [TKN_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arlock;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [63:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic s_rd_tvalid;
  logic s_rd_tready;
  logic [15:0] s_rd_tdata;
  logic s_rd_tlast;
  logic [4:0] s_rd_tid;
  logic [2:0] s_rd_tuser;
  logic m_req_valid;
  logic m_req_ready;
  logic [4:0] m_req_tag;
  logic [1:0] m_req_op;
  logic [2:0] m_req_die;
  logic [23:0] m_req_row;
  logic [1:0] m_req_ptype;
  logic [55:0] m_req_offsets;
  logic [1:0] m_req_sense;
  logic [7:0] m_req_mask;
  logic s_rsp_valid;
  logic s_rsp_ready;
  logic [4:0] s_rsp_tag;
  logic s_rsp_fail;
  logic s_host_tvalid;
  logic s_host_tready;
  logic [63:0] s_host_tdata;
  logic s_host_tlast;
  logic m_wr_tvalid;
  logic m_wr_tready;
  logic [15:0] m_wr_tdata;
  logic m_wr_tlast;
  logic [4:0] m_wr_tid;

  tkn_top #(
      .TKN_SOFT  (TKN_SOFT),
      .TKN_RLT   (TKN_RLT),
      .TKN_ADDR_W(TKN_ADDR_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (u_bus.rst_n),
      .irq          (u_bus.irq),
      .paddr        (u_bus.paddr),
      .psel         (u_bus.psel),
      .penable      (u_bus.penable),
      .pwrite       (u_bus.pwrite),
      .pwdata       (u_bus.pwdata),
      .pstrb        (u_bus.pstrb),
      .pprot        (u_bus.pprot),
      .prdata       (u_bus.prdata),
      .pready       (u_bus.pready),
      .pslverr      (u_bus.pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_rd_tvalid  (s_rd_tvalid),
      .s_rd_tready  (s_rd_tready),
      .s_rd_tdata   (s_rd_tdata),
      .s_rd_tlast   (s_rd_tlast),
      .s_rd_tid     (s_rd_tid),
      .s_rd_tuser   (s_rd_tuser),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_tag    (m_req_tag),
      .m_req_op     (m_req_op),
      .m_req_die    (m_req_die),
      .m_req_row    (m_req_row),
      .m_req_ptype  (m_req_ptype),
      .m_req_offsets(m_req_offsets),
      .m_req_sense  (m_req_sense),
      .m_req_mask   (m_req_mask),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_ready  (s_rsp_ready),
      .s_rsp_tag    (s_rsp_tag),
      .s_rsp_fail   (s_rsp_fail),
      .s_host_tvalid(s_host_tvalid),
      .s_host_tready(s_host_tready),
      .s_host_tdata (s_host_tdata),
      .s_host_tlast (s_host_tlast),
      .m_wr_tvalid  (m_wr_tvalid),
      .m_wr_tready  (m_wr_tready),
      .m_wr_tdata   (m_wr_tdata),
      .m_wr_tlast   (m_wr_tlast),
      .m_wr_tid     (m_wr_tid)
  );

  // Peers, reset together with the block
  tkn_tb_axi #(
      .ADDR_W(TKN_ADDR_W)
  ) u_axi (
      .clk          (clk),
      .rst_n        (u_bus.rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  tkn_tb_chan u_chan (
      .clk          (clk),
      .rst_n        (u_bus.rst_n),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_tag    (m_req_tag),
      .m_req_op     (m_req_op),
      .m_req_die    (m_req_die),
      .m_req_row    (m_req_row),
      .m_req_ptype  (m_req_ptype),
      .m_req_offsets(m_req_offsets),
      .m_req_sense  (m_req_sense),
      .m_req_mask   (m_req_mask),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_ready  (s_rsp_ready),
      .s_rsp_tag    (s_rsp_tag),
      .s_rsp_fail   (s_rsp_fail),
      .s_rd_tvalid  (s_rd_tvalid),
      .s_rd_tready  (s_rd_tready),
      .s_rd_tdata   (s_rd_tdata),
      .s_rd_tlast   (s_rd_tlast),
      .s_rd_tid     (s_rd_tid),
      .s_rd_tuser   (s_rd_tuser),
      .m_wr_tvalid  (m_wr_tvalid),
      .m_wr_tready  (m_wr_tready),
      .m_wr_tdata   (m_wr_tdata),
      .m_wr_tlast   (m_wr_tlast),
      .m_wr_tid     (m_wr_tid)
  );

  tkn_tb_host_stream u_host (
      .clk          (clk),
      .rst_n        (u_bus.rst_n),
      .s_host_tvalid(s_host_tvalid),
      .s_host_tready(s_host_tready),
      .s_host_tdata (s_host_tdata),
      .s_host_tlast (s_host_tlast)
  );

  // Cycle count, watchdog and stream measurement
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > max_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      finish_run(env.seed);
    end
    if (cycle - last_progress > stall_cycles) begin
      tb_error($sformatf("watchdog: no transfer for %0d cycles", stall_cycles));
      finish_run(env.seed);
    end
    if (u_bus.rst_n && measure_tready && s_rd_tvalid && !s_rd_tready) begin
      if (tready_drops < 5) tb_debug("s_rd_tready low while s_rd_tvalid high");
      tready_drops++;
    end
  end

  // Response port monitor and record address gate of the response tests
  always @(posedge clk) begin
    if (env != null)
      rsp_monitor(u_bus.rst_n, s_rsp_valid, s_rsp_ready, s_rsp_tag, s_rsp_fail, m_req_valid, m_req_ready,
                  m_req_tag, m_req_op, m_req_sense, m_axi_awvalid, m_axi_awready, 64'(m_axi_awaddr));
  end

  // Record write monitor of the admission tests
  always @(posedge clk) begin
    if (env != null)
      record_halt_monitor(u_bus.rst_n, m_axi_awvalid, m_axi_awready, 64'(m_axi_awaddr), m_axi_bvalid, m_axi_bready,
                          m_axi_bresp, u_bus.psel && u_bus.penable && u_bus.pready && u_bus.pwrite, u_bus.paddr,
                          u_bus.pwdata, u_bus.pstrb);
  end

  always @(negedge clk) begin
    if (env != null && record_gate) env.axi.aw_ready_pm = record_gate_pm(m_axi_awvalid, m_axi_awready, 64'(m_axi_awaddr));
  end

  initial begin
    automatic int unsigned seed = 1;
    automatic string code_path = "rtl/include/tkn_code.vh";
    tb_admit_tests test;
    // Start high so that the first reset is a real falling edge for every flop
    u_bus.rst_n = 1'b1;
    u_bus.psel = 1'b0;
    u_bus.penable = 1'b0;
    u_bus.pwrite = 1'b0;
    u_bus.paddr = '0;
    u_bus.pwdata = '0;
    u_bus.pstrb = '0;
    u_bus.pprot = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "top_clean_page";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CODE_VH=%s", code_path));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    verbose = $test$plusargs("VERBOSE");
    env = new(seed);
    tb_consts_init();
    $display("TEST %s seed %0d, TKN_SOFT=%0d TKN_RLT=%0d", test_name, seed, TKN_SOFT, TKN_RLT);
    if (tkn_model_init(code_path) != 0) begin
      tb_error($sformatf("reference model could not load %s", code_path));
      finish_run(seed);
    end
    tkn_rec_reset(TKN_SOFT, TKN_RLT);
    test = new(u_bus, TKN_SOFT, TKN_RLT, TKN_ADDR_W, code_path);
    test.pulse_reset(8);
    test.wait_cycles(2);
    test.run(test_name);
    finish_run(seed);
  end

endmodule
