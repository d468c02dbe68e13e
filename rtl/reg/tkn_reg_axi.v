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
    reg_client_ar_valid,
    reg_client_ar_ready,
    reg_client_ar_addr,
    reg_client_ar_len,
    reg_client_r_valid,
    reg_client_r_ready,
    reg_client_r_data,
    reg_client_r_err,
    reg_client_r_last,
    reg_client_aw_valid,
    reg_client_aw_ready,
    reg_client_aw_addr,
    reg_client_aw_len,
    reg_client_w_valid,
    reg_client_w_ready,
    reg_client_w_data,
    reg_client_w_last,
    reg_client_b_valid,
    reg_client_b_ready,
    reg_client_b_err,
    reg_axi_busy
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
  localparam [IDW-1:0] ID_OWN_WRITE = {ID_WRITE_GROUP, 2'd0};

  localparam integer R_FIFO_W = IDW + DW + 2;
  localparam integer B_FIFO_W = IDW + 1;
  localparam integer SLICE_DEPTH = 2;
  localparam integer SKID_DEPTH = 2;
  localparam integer CLIENT_OWN = 0;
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

  input wire [CLIENTS-1:0] reg_client_ar_valid;
  output wire [CLIENTS-1:0] reg_client_ar_ready;
  input wire [CLIENTS*AW-1:0] reg_client_ar_addr;
  input wire [CLIENTS*LENW-1:0] reg_client_ar_len;
  output wire [CLIENTS-1:0] reg_client_r_valid;
  input wire [CLIENTS-1:0] reg_client_r_ready;
  output wire [DW-1:0] reg_client_r_data;
  output wire reg_client_r_err;
  output wire reg_client_r_last;
  input wire [CLIENTS-1:0] reg_client_aw_valid;
  output wire [CLIENTS-1:0] reg_client_aw_ready;
  input wire [CLIENTS*AW-1:0] reg_client_aw_addr;
  input wire [CLIENTS*LENW-1:0] reg_client_aw_len;
  input wire [CLIENTS-1:0] reg_client_w_valid;
  output wire [CLIENTS-1:0] reg_client_w_ready;
  input wire [CLIENTS*DW-1:0] reg_client_w_data;
  input wire [CLIENTS-1:0] reg_client_w_last;
  output wire [CLIENTS-1:0] reg_client_b_valid;
  input wire [CLIENTS-1:0] reg_client_b_ready;
  output wire reg_client_b_err;
  output wire reg_axi_busy;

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

  // Put a two-entry skid buffer on the address and write data channels of
  // every other unit, so that their readies come from registers. The unit's
  // own ring clients are wired straight to the arbiter.
  wire [CLIENTS-1:0] reg_arb_ar_valid;
  wire [CLIENTS-1:0] reg_arb_ar_ready;
  wire [CLIENTS*AW-1:0] reg_arb_ar_addr;
  wire [CLIENTS*LENW-1:0] reg_arb_ar_len;
  wire [CLIENTS-1:0] reg_arb_aw_valid;
  wire [CLIENTS-1:0] reg_arb_aw_ready;
  wire [CLIENTS*AW-1:0] reg_arb_aw_addr;
  wire [CLIENTS*LENW-1:0] reg_arb_aw_len;
  wire [CLIENTS-1:0] reg_arb_w_valid;
  wire [CLIENTS-1:0] reg_arb_w_ready;
  wire [CLIENTS*DW-1:0] reg_arb_w_data;
  wire [CLIENTS-1:0] reg_arb_w_last;

  wire reg_own_b_hold;

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_skid
      if (client == CLIENT_OWN) begin : g_own
        assign reg_arb_ar_valid[client] = reg_client_ar_valid[client];
        assign reg_client_ar_ready[client] = reg_arb_ar_ready[client];
        assign reg_arb_ar_addr[client*AW+:AW] = reg_client_ar_addr[client*AW+:AW];
        assign reg_arb_ar_len[client*LENW+:LENW] = reg_client_ar_len[client*LENW+:LENW];
        assign reg_arb_aw_valid[client] = reg_client_aw_valid[client] && !reg_own_b_hold;
        assign reg_client_aw_ready[client] = reg_arb_aw_ready[client];
        assign reg_arb_aw_addr[client*AW+:AW] = reg_client_aw_addr[client*AW+:AW];
        assign reg_arb_aw_len[client*LENW+:LENW] = reg_client_aw_len[client*LENW+:LENW];
        assign reg_arb_w_valid[client] = reg_client_w_valid[client];
        assign reg_client_w_ready[client] = reg_arb_w_ready[client];
        assign reg_arb_w_data[client*DW+:DW] = reg_client_w_data[client*DW+:DW];
        assign reg_arb_w_last[client] = reg_client_w_last[client];
      end else begin : g_unit
        wire [SLICE_COUNT_W-1:0] reg_ar_count_unused;
        wire [SLICE_COUNT_W-1:0] reg_aw_count_unused;
        wire [SLICE_COUNT_W-1:0] reg_w_count_unused;

        tkn_fifo #(
            .WIDTH(AW + LENW),
            .DEPTH(SKID_DEPTH)
        ) u_ar_skid (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (reg_client_ar_valid[client]),
            .in_ready (reg_client_ar_ready[client]),
            .in_data  ({reg_client_ar_addr[client*AW+:AW], reg_client_ar_len[client*LENW+:LENW]}),
            .out_valid(reg_arb_ar_valid[client]),
            .out_ready(reg_arb_ar_ready[client]),
            .out_data ({reg_arb_ar_addr[client*AW+:AW], reg_arb_ar_len[client*LENW+:LENW]}),
            .count    (reg_ar_count_unused)
        );

        tkn_fifo #(
            .WIDTH(AW + LENW),
            .DEPTH(SKID_DEPTH)
        ) u_aw_skid (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (reg_client_aw_valid[client]),
            .in_ready (reg_client_aw_ready[client]),
            .in_data  ({reg_client_aw_addr[client*AW+:AW], reg_client_aw_len[client*LENW+:LENW]}),
            .out_valid(reg_arb_aw_valid[client]),
            .out_ready(reg_arb_aw_ready[client]),
            .out_data ({reg_arb_aw_addr[client*AW+:AW], reg_arb_aw_len[client*LENW+:LENW]}),
            .count    (reg_aw_count_unused)
        );

        tkn_fifo #(
            .WIDTH(DW + 1),
            .DEPTH(SKID_DEPTH)
        ) u_w_skid (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (reg_client_w_valid[client]),
            .in_ready (reg_client_w_ready[client]),
            .in_data  ({reg_client_w_data[client*DW+:DW], reg_client_w_last[client]}),
            .out_valid(reg_arb_w_valid[client]),
            .out_ready(reg_arb_w_ready[client]),
            .out_data ({reg_arb_w_data[client*DW+:DW], reg_arb_w_last[client]}),
            .count    (reg_w_count_unused)
        );
      end
    end
  endgenerate

  // Take no request until the first cycle after reset
  reg reg_axi_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_axi_open_q <= 1'b0;
    end else begin
      reg_axi_open_q <= 1'b1;
    end
  end

  // Register the read address
  reg                 reg_ar_valid_q;
  reg  [      AW-1:0] reg_ar_addr_q;
  reg  [    LENW-1:0] reg_ar_len_q;
  reg  [     IDW-1:0] reg_ar_id_q;
  reg  [CLIENT_W-1:0] reg_ar_last_q;
  wire                reg_ar_free;
  wire [ CLIENTS-1:0] reg_ar_grant;
  wire [CLIENT_W-1:0] reg_ar_index;
  wire                reg_ar_load;

  assign reg_ar_free = !reg_ar_valid_q || m_axi_arready;
  assign reg_ar_grant = rr_grant(reg_arb_ar_valid, reg_ar_last_q);
  assign reg_ar_index = grant_index(reg_ar_grant);
  assign reg_ar_load = reg_axi_open_q && reg_ar_free && (|reg_arb_ar_valid);
  assign reg_arb_ar_ready = reg_ar_load ? reg_ar_grant : {CLIENTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ar_valid_q <= 1'b0;
      reg_ar_addr_q  <= {AW{1'b0}};
      reg_ar_len_q   <= {LENW{1'b0}};
      reg_ar_id_q    <= {IDW{1'b0}};
      reg_ar_last_q  <= 2'd0;
    end else if (reg_ar_load) begin
      reg_ar_valid_q <= 1'b1;
      reg_ar_addr_q  <= reg_arb_ar_addr[reg_ar_index*AW+:AW];
      reg_ar_len_q   <= reg_arb_ar_len[reg_ar_index*LENW+:LENW];
      reg_ar_id_q    <= {ID_READ_GROUP, reg_ar_index};
      reg_ar_last_q  <= reg_ar_index;
    end else if (m_axi_arready) begin
      reg_ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid = reg_ar_valid_q;
  assign m_axi_araddr  = reg_ar_addr_q;
  assign m_axi_arlen   = {{(8 - LENW) {1'b0}}, reg_ar_len_q};
  assign m_axi_arid    = reg_ar_id_q;

  // Buffer the read data
  wire                     reg_r_in_ready;
  wire                     reg_r_out_valid;
  wire                     reg_r_out_ready;
  wire [     R_FIFO_W-1:0] reg_r_out_data;
  wire [SLICE_COUNT_W-1:0] reg_r_count_unused;
  wire [          IDW-1:0] reg_r_head_id;
  wire                     reg_r_head_err;
  wire                     reg_r_head_last;
  wire [      CLIENTS-1:0] reg_r_match;
  wire                     reg_r_take;

  tkn_fifo #(
      .WIDTH(R_FIFO_W),
      .DEPTH(SLICE_DEPTH)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (reg_r_in_ready),
      .in_data  ({m_axi_rid, m_axi_rdata, m_axi_rresp[1], m_axi_rlast}),
      .out_valid(reg_r_out_valid),
      .out_ready(reg_r_out_ready),
      .out_data (reg_r_out_data),
      .count    (reg_r_count_unused)
  );

  assign m_axi_rready = reg_r_in_ready;

  // OKAY and EXOKAY are success, SLVERR and DECERR are errors
  wire reg_rresp_low_unused;
  wire reg_bresp_low_unused;

  assign reg_rresp_low_unused = m_axi_rresp[0];
  assign reg_bresp_low_unused = m_axi_bresp[0];
  assign reg_r_head_id = reg_r_out_data[R_FIFO_W-1-:IDW];
  assign reg_client_r_data = reg_r_out_data[DW+1:2];
  assign reg_r_head_err = reg_r_out_data[1];
  assign reg_r_head_last = reg_r_out_data[0];
  assign reg_client_r_err = reg_r_head_err;
  assign reg_client_r_last = reg_r_head_last;

  // Route read data by ID. A beat with an unknown ID is dropped.
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_r_route
      localparam [CLIENT_W-1:0] INDEX = client;

      assign reg_r_match[client] = (reg_r_head_id == {ID_READ_GROUP, INDEX});
    end
  endgenerate

  assign reg_client_r_valid = reg_r_out_valid ? reg_r_match : {CLIENTS{1'b0}};
  assign reg_r_out_ready = (|(reg_r_match & reg_client_r_ready)) ||
      (reg_r_match == {CLIENTS{1'b0}});
  assign reg_r_take = reg_r_out_valid && reg_r_out_ready;

  // Register the write address
  reg                       reg_aw_valid_q;
  reg  [            AW-1:0] reg_aw_addr_q;
  reg  [          LENW-1:0] reg_aw_len_q;
  reg  [           IDW-1:0] reg_aw_id_q;
  reg  [      CLIENT_W-1:0] reg_aw_last_q;
  wire                      reg_aw_free;
  wire [       CLIENTS-1:0] reg_aw_grant;
  wire [      CLIENT_W-1:0] reg_aw_index;
  wire                      reg_aw_load;
  wire                      reg_worder_in_ready;
  wire                      reg_worder_out_valid;
  wire                      reg_worder_pop;
  wire [      CLIENT_W-1:0] reg_worder_head;
  wire [WORDER_COUNT_W-1:0] reg_worder_count_unused;

  assign reg_aw_free = !reg_aw_valid_q || m_axi_awready;
  assign reg_aw_grant = rr_grant(reg_arb_aw_valid, reg_aw_last_q);
  assign reg_aw_index = grant_index(reg_aw_grant);
  assign reg_aw_load = reg_axi_open_q && reg_aw_free && (|reg_arb_aw_valid) &&
      reg_worder_in_ready;
  assign reg_arb_aw_ready = reg_aw_load ? reg_aw_grant : {CLIENTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_aw_valid_q <= 1'b0;
      reg_aw_addr_q  <= {AW{1'b0}};
      reg_aw_len_q   <= {LENW{1'b0}};
      reg_aw_id_q    <= {IDW{1'b0}};
      reg_aw_last_q  <= 2'd0;
    end else if (reg_aw_load) begin
      reg_aw_valid_q <= 1'b1;
      reg_aw_addr_q  <= reg_arb_aw_addr[reg_aw_index*AW+:AW];
      reg_aw_len_q   <= reg_arb_aw_len[reg_aw_index*LENW+:LENW];
      reg_aw_id_q    <= {ID_WRITE_GROUP, reg_aw_index};
      reg_aw_last_q  <= reg_aw_index;
    end else if (m_axi_awready) begin
      reg_aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid = reg_aw_valid_q;
  assign m_axi_awaddr  = reg_aw_addr_q;
  assign m_axi_awlen   = {{(8 - LENW) {1'b0}}, reg_aw_len_q};
  assign m_axi_awid    = reg_aw_id_q;

  // Keep W beats in AW order across clients
  tkn_fifo #(
      .WIDTH(CLIENT_W),
      .DEPTH(WORDER_DEPTH)
  ) u_worder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reg_aw_load),
      .in_ready (reg_worder_in_ready),
      .in_data  (reg_aw_index),
      .out_valid(reg_worder_out_valid),
      .out_ready(reg_worder_pop),
      .out_data (reg_worder_head),
      .count    (reg_worder_count_unused)
  );

  // Register the write data
  reg                reg_w_valid_q;
  reg  [     DW-1:0] reg_w_data_q;
  reg                reg_w_last_q;
  wire               reg_w_free;
  wire [CLIENTS-1:0] reg_w_select;
  wire               reg_w_take;
  wire               reg_w_head_last;

  assign reg_w_free = !reg_w_valid_q || m_axi_wready;

  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_w_select
      localparam [CLIENT_W-1:0] INDEX = client;

      assign reg_w_select[client] = reg_worder_out_valid && (reg_worder_head == INDEX);
    end
  endgenerate

  assign reg_arb_w_ready = reg_w_free ? reg_w_select : {CLIENTS{1'b0}};
  assign reg_w_take = reg_w_free && (|(reg_w_select & reg_arb_w_valid));
  assign reg_w_head_last = reg_arb_w_last[reg_worder_head];
  assign reg_worder_pop = reg_w_take && reg_w_head_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_w_valid_q <= 1'b0;
      reg_w_data_q  <= {DW{1'b0}};
      reg_w_last_q  <= 1'b0;
    end else if (reg_w_take) begin
      reg_w_valid_q <= 1'b1;
      reg_w_data_q  <= reg_arb_w_data[reg_worder_head*DW+:DW];
      reg_w_last_q  <= reg_w_head_last;
    end else if (m_axi_wready) begin
      reg_w_valid_q <= 1'b0;
    end
  end

  assign m_axi_wvalid = reg_w_valid_q;
  assign m_axi_wdata  = reg_w_data_q;
  assign m_axi_wlast  = reg_w_last_q;

  // Buffer the write responses
  wire                     reg_b_in_ready;
  wire                     reg_b_out_valid;
  wire                     reg_b_out_ready;
  wire [     B_FIFO_W-1:0] reg_b_out_data;
  wire [SLICE_COUNT_W-1:0] reg_b_count_unused;
  wire [          IDW-1:0] reg_b_head_id;
  wire [      CLIENTS-1:0] reg_b_match;
  wire                     reg_b_take;

  tkn_fifo #(
      .WIDTH(B_FIFO_W),
      .DEPTH(SLICE_DEPTH)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (reg_b_in_ready),
      .in_data  ({m_axi_bid, m_axi_bresp[1]}),
      .out_valid(reg_b_out_valid),
      .out_ready(reg_b_out_ready),
      .out_data (reg_b_out_data),
      .count    (reg_b_count_unused)
  );

  assign m_axi_bready = reg_b_in_ready;
  assign reg_b_head_id = reg_b_out_data[B_FIFO_W-1-:IDW];
  assign reg_client_b_err = reg_b_out_data[0];

  // Route write responses by ID. A response with an unknown ID is dropped.
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_b_route
      localparam [CLIENT_W-1:0] INDEX = client;

      assign reg_b_match[client] = (reg_b_head_id == {ID_WRITE_GROUP, INDEX});
    end
  endgenerate

  assign reg_client_b_valid = reg_b_out_valid ? reg_b_match : {CLIENTS{1'b0}};
  assign reg_b_out_ready = (|(reg_b_match & reg_client_b_ready)) ||
      (reg_b_match == {CLIENTS{1'b0}});
  assign reg_b_take = reg_b_out_valid && reg_b_out_ready;

  // Hold back completion records from the cycle in which an error response
  // to a record write is taken at the port until the completion ring takes
  // it from the buffer and halts, so that no record address goes out after
  // that response. The response can wait in the buffer behind another
  // client's.
  reg  [SLICE_COUNT_W-1:0] reg_own_fail_count_q;
  wire                     reg_own_fail_in;
  wire                     reg_own_fail_out;

  assign reg_own_fail_in = m_axi_bvalid && reg_b_in_ready && m_axi_bresp[1] &&
      (m_axi_bid == ID_OWN_WRITE);
  assign reg_own_fail_out = reg_b_take && reg_b_match[CLIENT_OWN] && reg_client_b_err;
  assign reg_own_b_hold = reg_own_fail_in || (reg_own_fail_count_q != {SLICE_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_own_fail_count_q <= {SLICE_COUNT_W{1'b0}};
    end else if (reg_own_fail_in && !reg_own_fail_out) begin
      reg_own_fail_count_q <= reg_own_fail_count_q + 1'b1;
    end else if (reg_own_fail_out && !reg_own_fail_in) begin
      reg_own_fail_count_q <= reg_own_fail_count_q - 1'b1;
    end
  end

  // Count bursts in flight
  reg  [OUTSTANDING_W-1:0] reg_rd_outstanding;
  reg  [OUTSTANDING_W-1:0] reg_wr_outstanding;
  wire                     reg_rd_done;

  assign reg_rd_done = reg_r_take && reg_r_head_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rd_outstanding <= {OUTSTANDING_W{1'b0}};
      reg_wr_outstanding <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (reg_ar_load && !reg_rd_done) begin
        reg_rd_outstanding <= reg_rd_outstanding + 1'b1;
      end else if (!reg_ar_load && reg_rd_done &&
          (reg_rd_outstanding != {OUTSTANDING_W{1'b0}})) begin
        reg_rd_outstanding <= reg_rd_outstanding - 1'b1;
      end
      if (reg_aw_load && !reg_b_take) begin
        reg_wr_outstanding <= reg_wr_outstanding + 1'b1;
      end else if (!reg_aw_load && reg_b_take &&
          (reg_wr_outstanding != {OUTSTANDING_W{1'b0}})) begin
        reg_wr_outstanding <= reg_wr_outstanding - 1'b1;
      end
    end
  end

  assign reg_axi_busy = (reg_rd_outstanding != {OUTSTANDING_W{1'b0}}) ||
      (reg_wr_outstanding != {OUTSTANDING_W{1'b0}}) || reg_r_out_valid || reg_b_out_valid ||
      (|reg_arb_ar_valid[CLIENTS-1:1]) || (|reg_arb_aw_valid[CLIENTS-1:1]) ||
      (|reg_arb_w_valid[CLIENTS-1:1]);

endmodule
