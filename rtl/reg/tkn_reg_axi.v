// AXI4 master arbiter

module tkn_reg_axi (
    clk,
    rst_n,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awlock,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arlock,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    client_ar_valid,
    client_ar_ready,
    client_ar_addr,
    client_ar_len,
    client_r_valid,
    client_r_ready,
    client_r_data,
    client_r_err,
    client_r_last,
    client_aw_valid,
    client_aw_ready,
    client_aw_addr,
    client_aw_len,
    client_w_valid,
    client_w_ready,
    client_w_data,
    client_w_last,
    client_b_valid,
    client_b_ready,
    client_b_err,
    axi_busy
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam integer AW = TKN_ADDR_W;
  localparam integer DW = TKN_AXI_DATA_W;
  localparam integer IDW = TKN_AXI_ID_W;
  localparam integer LENW = TKN_AXI_LEN_W;

  // Clients: 0 the register unit itself, 1 the output unit, 2 the soft path
  localparam integer CLIENTS = 3;
  localparam integer CLIENT_W = 2;

  // Read IDs are 0 to 2 and write IDs 4 to 6
  localparam [1:0] ID_READ_GROUP = 2'b00;
  localparam [1:0] ID_WRITE_GROUP = 2'b01;

  localparam integer R_FIFO_W = IDW + DW + 2;
  localparam integer B_FIFO_W = IDW + 1;
  localparam integer SLICE_DEPTH = 2;
  localparam integer SLICE_COUNT_W = 2;
  localparam integer WORDER_DEPTH = 4;
  localparam integer WORDER_COUNT_W = 3;
  localparam integer OUTSTANDING_W = 8;

  localparam [2:0] AXI_SIZE_8B = 3'd3;
  localparam [1:0] AXI_BURST_INCR = 2'd1;
  localparam [3:0] AXI_CACHE_BUF_MOD = 4'b0011;

  input wire clk;
  input wire rst_n;

  output wire [IDW-1:0] m_axi_awid;
  output wire [AW-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DW-1:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [IDW-1:0] m_axi_arid;
  output wire [AW-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arqos;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [IDW-1:0] m_axi_rid;
  input wire [DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  input wire [CLIENTS-1:0] client_ar_valid;
  output wire [CLIENTS-1:0] client_ar_ready;
  input wire [CLIENTS*AW-1:0] client_ar_addr;
  input wire [CLIENTS*LENW-1:0] client_ar_len;
  output wire [CLIENTS-1:0] client_r_valid;
  input wire [CLIENTS-1:0] client_r_ready;
  output wire [DW-1:0] client_r_data;
  output wire client_r_err;
  output wire client_r_last;
  input wire [CLIENTS-1:0] client_aw_valid;
  output wire [CLIENTS-1:0] client_aw_ready;
  input wire [CLIENTS*AW-1:0] client_aw_addr;
  input wire [CLIENTS*LENW-1:0] client_aw_len;
  input wire [CLIENTS-1:0] client_w_valid;
  output wire [CLIENTS-1:0] client_w_ready;
  input wire [CLIENTS*DW-1:0] client_w_data;
  input wire [CLIENTS-1:0] client_w_last;
  output wire [CLIENTS-1:0] client_b_valid;
  input wire [CLIENTS-1:0] client_b_ready;
  output wire client_b_err;
  output wire axi_busy;

  // Round-robin choice, starting after the last grant
  function [CLIENTS-1:0] rr_grant;
    input [CLIENTS-1:0] request;
    input [CLIENT_W-1:0] last;
    begin
      rr_grant = {CLIENTS{1'b0}};
      case (last)
        2'd0: begin
          if (request[1]) rr_grant = 3'b010;
          else if (request[2]) rr_grant = 3'b100;
          else if (request[0]) rr_grant = 3'b001;
        end
        2'd1: begin
          if (request[2]) rr_grant = 3'b100;
          else if (request[0]) rr_grant = 3'b001;
          else if (request[1]) rr_grant = 3'b010;
        end
        default: begin
          if (request[0]) rr_grant = 3'b001;
          else if (request[1]) rr_grant = 3'b010;
          else if (request[2]) rr_grant = 3'b100;
        end
      endcase
    end
  endfunction

  function [CLIENT_W-1:0] grant_index;
    input [CLIENTS-1:0] grant;
    begin
      case (grant)
        3'b100:  grant_index = 2'd2;
        3'b010:  grant_index = 2'd1;
        default: grant_index = 2'd0;
      endcase
    end
  endfunction

  // Drive the fixed attributes
  assign m_axi_awsize  = AXI_SIZE_8B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_BUF_MOD;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_wstrb   = 8'hFF;
  assign m_axi_arsize  = AXI_SIZE_8B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_BUF_MOD;
  assign m_axi_arprot  = 3'd0;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arqos   = 4'd0;

  // Take no request until the first cycle after reset
  reg axi_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_open_q <= 1'b0;
    end else begin
      axi_open_q <= 1'b1;
    end
  end

  // Register the read address
  reg                 ar_valid_q;
  reg  [      AW-1:0] ar_addr_q;
  reg  [    LENW-1:0] ar_len_q;
  reg  [     IDW-1:0] ar_id_q;
  reg  [CLIENT_W-1:0] ar_last_q;
  wire                ar_free;
  wire [ CLIENTS-1:0] ar_grant;
  wire [CLIENT_W-1:0] ar_index;
  wire                ar_load;

  assign ar_free = !ar_valid_q || m_axi_arready;
  assign ar_grant = rr_grant(client_ar_valid, ar_last_q);
  assign ar_index = grant_index(ar_grant);
  assign ar_load = axi_open_q && ar_free && (|client_ar_valid);
  assign client_ar_ready = ar_load ? ar_grant : {CLIENTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= {AW{1'b0}};
      ar_len_q   <= {LENW{1'b0}};
      ar_id_q    <= {IDW{1'b0}};
      ar_last_q  <= 2'd0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= client_ar_addr[ar_index*AW+:AW];
      ar_len_q   <= client_ar_len[ar_index*LENW+:LENW];
      ar_id_q    <= {ID_READ_GROUP, ar_index};
      ar_last_q  <= ar_index;
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = {{(8 - LENW) {1'b0}}, ar_len_q};
  assign m_axi_arid    = ar_id_q;

  // Buffer the read data
  wire                     r_in_ready;
  wire                     r_out_valid;
  wire                     r_out_ready;
  wire [     R_FIFO_W-1:0] r_out_data;
  wire [SLICE_COUNT_W-1:0] r_count_unused;
  wire [          IDW-1:0] r_head_id;
  wire                     r_head_err;
  wire                     r_head_last;
  wire [      CLIENTS-1:0] r_match;
  wire                     r_take;

  tkn_fifo #(
      .WIDTH(R_FIFO_W),
      .DEPTH(SLICE_DEPTH)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (r_in_ready),
      .in_data  ({m_axi_rid, m_axi_rdata, m_axi_rresp[1], m_axi_rlast}),
      .out_valid(r_out_valid),
      .out_ready(r_out_ready),
      .out_data (r_out_data),
      .count    (r_count_unused)
  );

  assign m_axi_rready = r_in_ready;

  // OKAY and EXOKAY are success, SLVERR and DECERR are errors
  wire rresp_low_unused;
  wire bresp_low_unused;

  assign rresp_low_unused = m_axi_rresp[0];
  assign bresp_low_unused = m_axi_bresp[0];
  assign r_head_id = r_out_data[R_FIFO_W-1-:IDW];
  assign client_r_data = r_out_data[DW+1:2];
  assign r_head_err = r_out_data[1];
  assign r_head_last = r_out_data[0];
  assign client_r_err = r_head_err;
  assign client_r_last = r_head_last;

  // Route read data by ID. A beat with an unknown ID is dropped.
  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_r_route
      localparam [CLIENT_W-1:0] INDEX = client;

      assign r_match[client] = (r_head_id == {ID_READ_GROUP, INDEX});
    end
  endgenerate

  assign client_r_valid = r_out_valid ? r_match : {CLIENTS{1'b0}};
  assign r_out_ready = (|(r_match & client_r_ready)) || (r_match == {CLIENTS{1'b0}});
  assign r_take = r_out_valid && r_out_ready;

  // Register the write address
  reg                       aw_valid_q;
  reg  [            AW-1:0] aw_addr_q;
  reg  [          LENW-1:0] aw_len_q;
  reg  [           IDW-1:0] aw_id_q;
  reg  [      CLIENT_W-1:0] aw_last_q;
  wire                      aw_free;
  wire [       CLIENTS-1:0] aw_grant;
  wire [      CLIENT_W-1:0] aw_index;
  wire                      aw_load;
  wire                      worder_in_ready;
  wire                      worder_out_valid;
  wire                      worder_pop;
  wire [      CLIENT_W-1:0] worder_head;
  wire [WORDER_COUNT_W-1:0] worder_count_unused;

  assign aw_free = !aw_valid_q || m_axi_awready;
  assign aw_grant = rr_grant(client_aw_valid, aw_last_q);
  assign aw_index = grant_index(aw_grant);
  assign aw_load = axi_open_q && aw_free && (|client_aw_valid) && worder_in_ready;
  assign client_aw_ready = aw_load ? aw_grant : {CLIENTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= {AW{1'b0}};
      aw_len_q   <= {LENW{1'b0}};
      aw_id_q    <= {IDW{1'b0}};
      aw_last_q  <= 2'd0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= client_aw_addr[aw_index*AW+:AW];
      aw_len_q   <= client_aw_len[aw_index*LENW+:LENW];
      aw_id_q    <= {ID_WRITE_GROUP, aw_index};
      aw_last_q  <= aw_index;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = {{(8 - LENW) {1'b0}}, aw_len_q};
  assign m_axi_awid    = aw_id_q;

  // Keep W beats in AW order across clients
  tkn_fifo #(
      .WIDTH(CLIENT_W),
      .DEPTH(WORDER_DEPTH)
  ) u_worder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (worder_in_ready),
      .in_data  (aw_index),
      .out_valid(worder_out_valid),
      .out_ready(worder_pop),
      .out_data (worder_head),
      .count    (worder_count_unused)
  );

  // Register the write data
  reg                w_valid_q;
  reg  [     DW-1:0] w_data_q;
  reg                w_last_q;
  wire               w_free;
  wire [CLIENTS-1:0] w_select;
  wire               w_take;
  wire               w_head_last;

  assign w_free = !w_valid_q || m_axi_wready;

  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_w_select
      localparam [CLIENT_W-1:0] INDEX = client;

      assign w_select[client] = worder_out_valid && (worder_head == INDEX);
    end
  endgenerate

  assign client_w_ready = w_free ? w_select : {CLIENTS{1'b0}};
  assign w_take = w_free && (|(w_select & client_w_valid));
  assign w_head_last = client_w_last[worder_head];
  assign worder_pop = w_take && w_head_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_data_q  <= {DW{1'b0}};
      w_last_q  <= 1'b0;
    end else if (w_take) begin
      w_valid_q <= 1'b1;
      w_data_q  <= client_w_data[worder_head*DW+:DW];
      w_last_q  <= w_head_last;
    end else if (m_axi_wready) begin
      w_valid_q <= 1'b0;
    end
  end

  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata  = w_data_q;
  assign m_axi_wlast  = w_last_q;

  // Buffer the write responses
  wire                     b_in_ready;
  wire                     b_out_valid;
  wire                     b_out_ready;
  wire [     B_FIFO_W-1:0] b_out_data;
  wire [SLICE_COUNT_W-1:0] b_count_unused;
  wire [          IDW-1:0] b_head_id;
  wire [      CLIENTS-1:0] b_match;
  wire                     b_take;

  tkn_fifo #(
      .WIDTH(B_FIFO_W),
      .DEPTH(SLICE_DEPTH)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (b_in_ready),
      .in_data  ({m_axi_bid, m_axi_bresp[1]}),
      .out_valid(b_out_valid),
      .out_ready(b_out_ready),
      .out_data (b_out_data),
      .count    (b_count_unused)
  );

  assign m_axi_bready = b_in_ready;
  assign b_head_id = b_out_data[B_FIFO_W-1-:IDW];
  assign client_b_err = b_out_data[0];

  // Route write responses by ID. A response with an unknown ID is dropped.
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_b_route
      localparam [CLIENT_W-1:0] INDEX = client;

      assign b_match[client] = (b_head_id == {ID_WRITE_GROUP, INDEX});
    end
  endgenerate

  assign client_b_valid = b_out_valid ? b_match : {CLIENTS{1'b0}};
  assign b_out_ready = (|(b_match & client_b_ready)) || (b_match == {CLIENTS{1'b0}});
  assign b_take = b_out_valid && b_out_ready;

  // Count bursts in flight
  reg  [OUTSTANDING_W-1:0] rd_outstanding;
  reg  [OUTSTANDING_W-1:0] wr_outstanding;
  wire                     rd_done;

  assign rd_done = r_take && r_head_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding <= {OUTSTANDING_W{1'b0}};
      wr_outstanding <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (ar_load && !rd_done) begin
        rd_outstanding <= rd_outstanding + 1'b1;
      end else if (!ar_load && rd_done && (rd_outstanding != {OUTSTANDING_W{1'b0}})) begin
        rd_outstanding <= rd_outstanding - 1'b1;
      end
      if (aw_load && !b_take) begin
        wr_outstanding <= wr_outstanding + 1'b1;
      end else if (!aw_load && b_take && (wr_outstanding != {OUTSTANDING_W{1'b0}})) begin
        wr_outstanding <= wr_outstanding - 1'b1;
      end
    end
  end

  assign axi_busy = (rd_outstanding != {OUTSTANDING_W{1'b0}}) ||
      (wr_outstanding != {OUTSTANDING_W{1'b0}}) || r_out_valid || b_out_valid;

endmodule
