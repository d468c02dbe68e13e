// Gate-level reset testbench

`timescale 1ns / 1ps

module tkn_gate_tb #(
    parameter integer TKN_SOFT = 1
);

  localparam ADDR_W = 40;
  localparam PERIOD = 12.5;
  localparam SAMPLE = 5.25;

  // Registers read after reset
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_BUILD = 12'h004;
  localparam [11:0] REG_CTRL = 12'h008;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_IRQ_STATUS = 12'h010;
  localparam [11:0] REG_JQ_HEAD = 12'h02C;
  localparam [11:0] REG_CQ_TAIL = 12'h04C;
  localparam [11:0] REG_ERASE_THR = 12'h070;
  localparam [11:0] REG_RLT_CFG = 12'h074;
  localparam [11:0] REG_SOFT_DELTA = 12'h084;
  localparam [11:0] REG_RR_SPLIT = 12'h088;
  localparam [11:0] REG_PAGE_LEVELS = 12'h08C;
  localparam [11:0] REG_BF_THR0 = 12'h090;
  localparam [11:0] REG_BF_THR1 = 12'h094;
  localparam [11:0] REG_BF_THR7 = 12'h0AC;
  localparam [11:0] REG_RETRY_LO0 = 12'h100;
  localparam [11:0] REG_RETRY_HI15 = 12'h17C;
  localparam [11:0] REG_LLR3 = 12'h18C;
  localparam [11:0] REG_RETRY_ACT_LO1 = 12'h208;
  localparam [11:0] REG_LLR_ACT7 = 12'h29C;
  localparam [11:0] REG_LEARNED_LO2 = 12'h2D0;
  localparam [11:0] REG_CNT_CLEAN = 12'h300;
  localparam [11:0] REG_CNT_READS = 12'h324;
  localparam [11:0] REG_BIN_BITS0 = 12'h380;
  localparam [31:0] BUILD_VALUE = TKN_SOFT ? 32'h2020_0803 : 32'h2020_0802;

  reg clk;
  reg rst_n;
  reg [11:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  wire [3:0] m_axi_awid;
  wire [ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awlock;
  wire [3:0] m_axi_awqos;
  wire m_axi_awvalid;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arlock;
  wire [3:0] m_axi_arqos;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_rd_tready;
  wire m_req_valid;
  wire [4:0] m_req_tag;
  wire [1:0] m_req_op;
  wire [2:0] m_req_die;
  wire [23:0] m_req_row;
  wire [1:0] m_req_ptype;
  wire [55:0] m_req_offsets;
  wire [1:0] m_req_sense;
  wire [7:0] m_req_mask;
  wire s_rsp_ready;
  wire s_host_tready;
  wire m_wr_tvalid;
  wire [15:0] m_wr_tdata;
  wire m_wr_tlast;
  wire [4:0] m_wr_tid;

  integer errors;
  integer checks;
  integer edge_count;
  integer x_control;
  integer x_data;
  reg expect_known;
  reg [31:0] value;

  // Peers idle: every input other than the clock, reset and APB is held at 0
  tkn_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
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
      .m_axi_awready(1'b0),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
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
      .m_axi_arready(1'b0),
      .m_axi_rid    (4'd0),
      .m_axi_rdata  (64'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .s_rd_tvalid  (1'b0),
      .s_rd_tready  (s_rd_tready),
      .s_rd_tdata   (16'd0),
      .s_rd_tlast   (1'b0),
      .s_rd_tid     (5'd0),
      .s_rd_tuser   (3'd0),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (1'b0),
      .m_req_tag    (m_req_tag),
      .m_req_op     (m_req_op),
      .m_req_die    (m_req_die),
      .m_req_row    (m_req_row),
      .m_req_ptype  (m_req_ptype),
      .m_req_offsets(m_req_offsets),
      .m_req_sense  (m_req_sense),
      .m_req_mask   (m_req_mask),
      .s_rsp_valid  (1'b0),
      .s_rsp_ready  (s_rsp_ready),
      .s_rsp_tag    (5'd0),
      .s_rsp_fail   (1'b0),
      .s_host_tvalid(1'b0),
      .s_host_tready(s_host_tready),
      .s_host_tdata (64'd0),
      .s_host_tlast (1'b0),
      .m_wr_tvalid  (m_wr_tvalid),
      .m_wr_tready  (1'b0),
      .m_wr_tdata   (m_wr_tdata),
      .m_wr_tlast   (m_wr_tlast),
      .m_wr_tid     (m_wr_tid)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  task fail;
    input [8*96-1:0] message;
    begin
      errors = errors + 1;
      $display("[%0t] ERROR %0s", $time, message);
    end
  endtask

  // Report one output that is not 0 or 1
  task known;
    input [8*24-1:0] name;
    input is_x;
    input control;
    begin
      checks = checks + 1;
      if (is_x) begin
        if (control) x_control = x_control + 1;
        else x_data = x_data + 1;
        $display("[%0t] %0s output %0s is not 0 or 1", $time, control ? "control" : "data", name);
      end
    end
  endtask

  task check_outputs;
    begin
      x_control = 0;
      x_data = 0;
      known("irq", ^irq === 1'bx, 1);
      known("pready", ^pready === 1'bx, 1);
      known("pslverr", ^pslverr === 1'bx, 1);
      known("prdata", ^prdata === 1'bx, 0);
      known("m_axi_awvalid", ^m_axi_awvalid === 1'bx, 1);
      known("m_axi_awid", ^m_axi_awid === 1'bx, 0);
      known("m_axi_awaddr", ^m_axi_awaddr === 1'bx, 0);
      known("m_axi_awlen", ^m_axi_awlen === 1'bx, 0);
      known("m_axi_awsize", ^m_axi_awsize === 1'bx, 0);
      known("m_axi_awburst", ^m_axi_awburst === 1'bx, 0);
      known("m_axi_awcache", ^m_axi_awcache === 1'bx, 0);
      known("m_axi_awprot", ^m_axi_awprot === 1'bx, 0);
      known("m_axi_awlock", ^m_axi_awlock === 1'bx, 0);
      known("m_axi_awqos", ^m_axi_awqos === 1'bx, 0);
      known("m_axi_wvalid", ^m_axi_wvalid === 1'bx, 1);
      known("m_axi_wlast", ^m_axi_wlast === 1'bx, 1);
      known("m_axi_wdata", ^m_axi_wdata === 1'bx, 0);
      known("m_axi_wstrb", ^m_axi_wstrb === 1'bx, 0);
      known("m_axi_bready", ^m_axi_bready === 1'bx, 1);
      known("m_axi_arvalid", ^m_axi_arvalid === 1'bx, 1);
      known("m_axi_arid", ^m_axi_arid === 1'bx, 0);
      known("m_axi_araddr", ^m_axi_araddr === 1'bx, 0);
      known("m_axi_arlen", ^m_axi_arlen === 1'bx, 0);
      known("m_axi_arsize", ^m_axi_arsize === 1'bx, 0);
      known("m_axi_arburst", ^m_axi_arburst === 1'bx, 0);
      known("m_axi_arcache", ^m_axi_arcache === 1'bx, 0);
      known("m_axi_arprot", ^m_axi_arprot === 1'bx, 0);
      known("m_axi_arlock", ^m_axi_arlock === 1'bx, 0);
      known("m_axi_arqos", ^m_axi_arqos === 1'bx, 0);
      known("m_axi_rready", ^m_axi_rready === 1'bx, 1);
      known("s_rd_tready", ^s_rd_tready === 1'bx, 1);
      known("m_req_valid", ^m_req_valid === 1'bx, 1);
      known("m_req_tag", ^m_req_tag === 1'bx, 0);
      known("m_req_op", ^m_req_op === 1'bx, 0);
      known("m_req_die", ^m_req_die === 1'bx, 0);
      known("m_req_row", ^m_req_row === 1'bx, 0);
      known("m_req_ptype", ^m_req_ptype === 1'bx, 0);
      known("m_req_offsets", ^m_req_offsets === 1'bx, 0);
      known("m_req_sense", ^m_req_sense === 1'bx, 0);
      known("m_req_mask", ^m_req_mask === 1'bx, 0);
      known("s_rsp_ready", ^s_rsp_ready === 1'bx, 1);
      known("s_host_tready", ^s_host_tready === 1'bx, 1);
      known("m_wr_tvalid", ^m_wr_tvalid === 1'bx, 1);
      known("m_wr_tlast", ^m_wr_tlast === 1'bx, 1);
      known("m_wr_tdata", ^m_wr_tdata === 1'bx, 0);
      known("m_wr_tid", ^m_wr_tid === 1'bx, 0);
      if (expect_known && (x_control != 0 || x_data != 0)) begin
        errors = errors + 1;
        $display("[%0t] ERROR %0d control and %0d data outputs are not 0 or 1", $time, x_control, x_data);
      end
    end
  endtask

  // No valid or ready output, PREADY included, may be high in reset
  task check_quiet;
    input [8*24-1:0] when;
    begin
      if ((pready | m_axi_awvalid | m_axi_wvalid | m_axi_arvalid | m_req_valid | m_wr_tvalid |
           m_axi_bready | m_axi_rready | s_rd_tready | s_rsp_ready | s_host_tready) !== 1'b0) begin
        errors = errors + 1;
        $display("[%0t] ERROR a valid or ready output is not 0 %0s", $time, when);
      end
    end
  endtask

  // Wait until just before the next rising edge
  task before_edge;
    begin
      @(negedge clk);
      #(SAMPLE);
    end
  endtask

  // Wait states of a read, by address range
  function integer apb_waits;
    input [11:0] addr;
    begin
      if ((addr >= 12'h2C0 && addr <= 12'h2FC) || (addr >= 12'h300 && addr <= 12'h334) ||
          (addr >= 12'h380 && addr <= 12'h3BC)) begin
        apb_waits = 2;
      end else begin
        apb_waits = 0;
      end
    end
  endfunction

  // APB read with its setup phase in the current cycle, checked just before each edge
  task apb_read;
    input [11:0] addr;
    output [31:0] data;
    integer waited;
    begin
      paddr = addr;
      pwrite = 1'b0;
      psel = 1'b1;
      penable = 1'b0;
      #(SAMPLE);
      @(negedge clk);
      penable = 1'b1;
      #(SAMPLE);
      waited = 0;
      while (pready !== 1'b1 && waited < 20) begin
        if (pready !== 1'b0) fail("PREADY is neither 0 nor 1 in an access phase");
        before_edge;
        waited = waited + 1;
      end
      if (waited != apb_waits(addr)) begin
        errors = errors + 1;
        $display("[%0t] ERROR read of 0x%03h took %0d wait states, not %0d", $time, addr, waited,
                 apb_waits(addr));
      end
      data = prdata;
      if (pslverr !== 1'b0) begin
        errors = errors + 1;
        $display("[%0t] ERROR read of 0x%03h answered with PSLVERR %b", $time, addr, pslverr);
      end
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task apb_write;
    input [11:0] addr;
    input [31:0] data;
    begin
      @(negedge clk);
      paddr = addr;
      pwrite = 1'b1;
      pwdata = data;
      pstrb = 4'hF;
      psel = 1'b1;
      penable = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      #(SAMPLE);
      if (pready !== 1'b1 || pslverr !== 1'b0) begin
        errors = errors + 1;
        $display("[%0t] ERROR write of 0x%03h: PREADY %b PSLVERR %b", $time, addr, pready, pslverr);
      end
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      pstrb = 4'h0;
    end
  endtask

  task expect_reg;
    input [11:0] addr;
    input [31:0] expected;
    input [31:0] mask;
    reg [31:0] seen;
    begin
      @(negedge clk);
      apb_read(addr, seen);
      checks = checks + 1;
      if ((seen & mask) !== (expected & mask)) begin
        errors = errors + 1;
        $display("[%0t] ERROR register 0x%03h reads 0x%08h, reset value 0x%08h (mask 0x%08h)", $time, addr, seen,
                 expected, mask);
      end
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'd0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
    $display("TEST gate_reset: synthesized TKN_SOFT=%0d netlist, every flop and RAM word starting at X", TKN_SOFT);

    // Reset asserted between edges, with every flop still unknown
    #(PERIOD / 4);
    expect_known = 1'b0;
    check_outputs;
    expect_known = 1'b1;
    errors = 0;
    checks = 0;
    if (x_control == 0) fail("no control output unknown before reset, so the flops did not start at X");
    else
      $display("[%0t] before reset: %0d control and %0d data outputs unknown, as expected", $time, x_control, x_data);
    rst_n = 1'b0;
    #1;
    check_quiet("right after reset is asserted");
    repeat (8) begin
      before_edge;
      check_quiet("in reset");
    end
    $display("[%0t] outputs in reset", $time);
    check_outputs;

    // Release between edges and open an APB read in the first cycle after it
    @(negedge clk);
    rst_n = 1'b1;
    paddr = REG_RR_SPLIT;
    pwrite = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    #(SAMPLE);
    if (pready !== 1'b0) fail("PREADY not low before the first edge after reset");
    check_quiet("before the first edge after reset");
    @(negedge clk);
    penable = 1'b1;
    #(SAMPLE);
    if (pready !== 1'b0) fail("PREADY not low before the second edge after reset");
    check_quiet("before the second edge after reset");
    edge_count = 3;
    @(negedge clk);
    #(SAMPLE);
    while (pready !== 1'b1 && edge_count < 40) begin
      before_edge;
      edge_count = edge_count + 1;
    end
    if (edge_count != 4) begin
      errors = errors + 1;
      $display("[%0t] ERROR first APB access after reset completed on edge %0d, not on edge 4", $time, edge_count);
    end
    checks = checks + 1;
    if (prdata !== 32'h0104_0208) begin
      errors = errors + 1;
      $display("[%0t] ERROR RR_SPLIT read 0x%08h in the first access after reset, reset value 0x01040208", $time,
               prdata);
    end else begin
      $display("[%0t] first access after reset completed on edge 4: RR_SPLIT 0x%08h", $time, prdata);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // Every output known once the block is out of reset
    repeat (4) before_edge;
    $display("[%0t] outputs after reset", $time);
    check_outputs;

    // Reset values of the register map
    $display("[%0t] register reset values", $time);
    expect_reg(REG_ID, 32'h544B_4E31, 32'hFFFF_FFFF);
    expect_reg(REG_BUILD, BUILD_VALUE, 32'hFFFF_FFFF);
    expect_reg(REG_CTRL, 32'h0, 32'hFFFF_FFFF);
    expect_reg(REG_STATUS, 32'h1, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF);
    expect_reg(REG_JQ_HEAD, 32'h0, 32'hFFFF_FFFF);
    expect_reg(REG_CQ_TAIL, 32'h0, 32'hFFFF_FFFF);
    expect_reg(REG_ERASE_THR, 32'd128, 32'hFFFF_FFFF);
    expect_reg(REG_RLT_CFG, 32'd16, 32'hFFFF_FFFF);
    expect_reg(REG_SOFT_DELTA, 32'h0008_0402, 32'hFFFF_FFFF);
    expect_reg(REG_PAGE_LEVELS, 32'h0844_2A11, 32'hFFFF_FFFF);
    expect_reg(REG_BF_THR0, 32'h0013_0004, 32'hFFFF_FFFF);
    expect_reg(REG_BF_THR1, 32'h0003_0060, 32'hFFFF_FFFF);
    expect_reg(REG_BF_THR7, 32'h0004_07FF, 32'hFFFF_FFFF);
    expect_reg(REG_RETRY_LO0, 32'hFEFE_FEFE, 32'hFFFF_FFFF);
    expect_reg(REG_RETRY_HI15, 32'h0010_1010, 32'hFFFF_FFFF);
    expect_reg(REG_LLR3, 32'hFDB9_7531, 32'hFFFF_FFFF);
    expect_reg(REG_RETRY_ACT_LO1, 32'h0202_0202, 32'hFFFF_FFFF);
    expect_reg(REG_LLR_ACT7, 32'hFDB9_7531, 32'hFFFF_FFFF);
    expect_reg(REG_LEARNED_LO2, 32'h0, 32'hFFFF_FFFF);
    expect_reg(REG_CNT_CLEAN, 32'h0, 32'hFFFF_FFFF);
    expect_reg(REG_CNT_READS, 32'h0, 32'hFFFF_FFFF);
    expect_reg(REG_BIN_BITS0, 32'h0, 32'hFFFF_FFFF);

    // A register written and read back through the netlist
    apb_write(12'h060, 32'h1234_567F);
    expect_reg(12'h060, 32'h1234_5678, 32'hFFFF_FFFF);

    // Still known after the tracking cache's flush of every die
    repeat (300) before_edge;
    $display("[%0t] outputs after the tracking flush", $time);
    check_outputs;
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE at its reset value");

    if (errors == 0) $display("RESULT gate_reset PASSED (%0d checks)", checks);
    else $display("RESULT gate_reset FAILED with %0d errors (%0d checks)", errors, checks);
    $finish;
  end

endmodule
