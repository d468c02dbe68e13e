// Check-node lanes and compressed message storage

module tkn_cnu (
    clk,
    rst_n,
    lsd_cnu_start,
    lsd_cnu_rd_en_s0,
    lsd_cnu_rd_edge_s0,
    lsd_cnu_rd_valid_s2,
    lsd_cnu_rd_pos_s1,
    lsd_cnu_rd_last_s2,
    lsd_cnu_rd_layer_s2,
    lsd_cnu_rd_iter1_s2,
    cnu_lsd_rd_msg_s2,
    lsd_cnu_rd_valid_s3,
    lsd_cnu_rd_first_s3,
    lsd_cnu_rd_last_s3,
    lsd_cnu_rd_pos_s3,
    lsd_cnu_rd_layer_s3,
    lsd_cnu_rd_set_s3,
    lsd_cnu_rd_v2c_s3,
    lsd_cnu_wr_pos_s1,
    lsd_cnu_wr_set_s1,
    lsd_cnu_wr_sign_s1,
    cnu_lsd_wr_msg_s2,
    lsd_cnu_wr_en_s3,
    lsd_cnu_wr_edge_s3
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer EDGE_W = TKN_CODE_EDGE_W;
  localparam integer LAYER_W = TKN_CODE_LAYER_W;
  localparam integer POS_W = TKN_CODE_DEG_W;
  localparam integer Q_W = 6;
  localparam integer MSG_W = 5;
  localparam integer SCALED_W = 4;
  localparam integer ROW_W = POS_W + 2 * SCALED_W;

  // Row data is read and written over 8 cycles of 16 lanes each
  localparam integer GROUPS = 8;
  localparam integer GROUP_W = 3;
  localparam integer GROUP_LANES = TKN_Z / GROUPS;
  localparam integer ROW_RAM_W = GROUP_LANES * ROW_W;
  localparam integer ROW_RAM_DEPTH = TKN_CODE_ROWS * GROUPS;
  localparam integer ROW_ADDR_W = LAYER_W + GROUP_W;
  localparam integer LAST_LAYER_INDEX = TKN_CODE_ROWS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INDEX[LAYER_W-1:0];
  localparam [LAYER_W-1:0] FIRST_LAYER = {LAYER_W{1'b0}};
  localparam [LAYER_W-1:0] SECOND_LAYER = {{(LAYER_W - 1) {1'b0}}, 1'b1};
  localparam [LAYER_W-1:0] LAYER_STEP = 2;
  localparam [GROUP_W-1:0] FIRST_GROUP = {GROUP_W{1'b0}};
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire lsd_cnu_start;
  input wire lsd_cnu_rd_en_s0;
  input wire [EDGE_W-1:0] lsd_cnu_rd_edge_s0;
  input wire lsd_cnu_rd_valid_s2;
  input wire [POS_W-1:0] lsd_cnu_rd_pos_s1;
  input wire lsd_cnu_rd_last_s2;
  input wire [LAYER_W-1:0] lsd_cnu_rd_layer_s2;
  input wire lsd_cnu_rd_iter1_s2;
  output wire [TKN_Z*MSG_W-1:0] cnu_lsd_rd_msg_s2;
  input wire lsd_cnu_rd_valid_s3;
  input wire lsd_cnu_rd_first_s3;
  input wire lsd_cnu_rd_last_s3;
  input wire [POS_W-1:0] lsd_cnu_rd_pos_s3;
  input wire [LAYER_W-1:0] lsd_cnu_rd_layer_s3;
  input wire lsd_cnu_rd_set_s3;
  input wire [TKN_Z*Q_W-1:0] lsd_cnu_rd_v2c_s3;
  input wire [POS_W-1:0] lsd_cnu_wr_pos_s1;
  input wire lsd_cnu_wr_set_s1;
  input wire [TKN_Z-1:0] lsd_cnu_wr_sign_s1;
  output wire [TKN_Z*MSG_W-1:0] cnu_lsd_wr_msg_s2;
  input wire lsd_cnu_wr_en_s3;
  input wire [EDGE_W-1:0] lsd_cnu_wr_edge_s3;

  // Row-data prefetch and write-back
  reg cnu_pf_active_q;
  reg [GROUP_W-1:0] cnu_pf_group_q;
  reg [LAYER_W-1:0] cnu_pf_layer_q;
  reg cnu_pf_load_q;
  reg [GROUP_W-1:0] cnu_pf_load_group_q;
  reg cnu_rw_active_q;
  reg [GROUP_W-1:0] cnu_rw_group_q;
  reg [LAYER_W-1:0] cnu_rw_layer_q;

  // Edge signs to store
  reg [TKN_Z-1:0] cnu_edge_sign_s3;

  wire cnu_copy;
  wire cnu_zero_next;
  wire [LAYER_W-1:0] cnu_pf_target;
  wire [TKN_Z-1:0] cnu_sign_s1;
  wire [TKN_Z-1:0] cnu_edge_sign_s2;
  wire [ROW_RAM_W-1:0] cnu_row_rd_data;
  wire [TKN_Z*ROW_W-1:0] cnu_row_out;
  wire [ROW_RAM_W-1:0] cnu_row_wr_data;

  genvar group;

  // Move to the next layer's row data after the last circulant of a layer
  //
  // The layer after next is fetched into the free buffer. In iteration 1
  // every stored message is zero, so that buffer is cleared instead, and
  // nothing is read from a row-data RAM that holds an older codeword's data.
  assign cnu_copy = lsd_cnu_rd_valid_s2 && lsd_cnu_rd_last_s2;
  assign cnu_zero_next = cnu_copy && lsd_cnu_rd_iter1_s2 && (lsd_cnu_rd_layer_s2 < LAST_LAYER - 1'b1);
  assign cnu_pf_target = (lsd_cnu_rd_layer_s2 == LAST_LAYER) ? SECOND_LAYER :
      (lsd_cnu_rd_layer_s2 == LAST_LAYER - 1'b1) ? FIRST_LAYER : lsd_cnu_rd_layer_s2 + LAYER_STEP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_pf_active_q <= 1'b0;
      cnu_pf_group_q <= FIRST_GROUP;
      cnu_pf_layer_q <= FIRST_LAYER;
      cnu_pf_load_q <= 1'b0;
      cnu_pf_load_group_q <= FIRST_GROUP;
    end else begin
      cnu_pf_load_q <= cnu_pf_active_q && !lsd_cnu_start;
      cnu_pf_load_group_q <= cnu_pf_group_q;
      if (lsd_cnu_start) begin
        cnu_pf_active_q <= 1'b0;
      end else if (cnu_copy && !cnu_zero_next) begin
        cnu_pf_active_q <= 1'b1;
        cnu_pf_group_q  <= FIRST_GROUP;
        cnu_pf_layer_q  <= cnu_pf_target;
      end else if (cnu_pf_active_q) begin
        cnu_pf_group_q <= cnu_pf_group_q + 1'b1;
        if (cnu_pf_group_q == LAST_GROUP) begin
          cnu_pf_active_q <= 1'b0;
        end
      end
    end
  end

  // Write a finished layer's row data back over the next 8 cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_rw_active_q <= 1'b0;
      cnu_rw_group_q  <= FIRST_GROUP;
      cnu_rw_layer_q  <= FIRST_LAYER;
    end else begin
      if (lsd_cnu_start) begin
        cnu_rw_active_q <= 1'b0;
      end else if (lsd_cnu_rd_valid_s3 && lsd_cnu_rd_last_s3) begin
        cnu_rw_active_q <= 1'b1;
        cnu_rw_group_q  <= FIRST_GROUP;
        cnu_rw_layer_q  <= lsd_cnu_rd_layer_s3;
      end else if (cnu_rw_active_q) begin
        cnu_rw_group_q <= cnu_rw_group_q + 1'b1;
        if (cnu_rw_group_q == LAST_GROUP) begin
          cnu_rw_active_q <= 1'b0;
        end
      end
    end
  end

  // Select the group being written
  assign cnu_row_wr_data = cnu_row_out[ROW_RAM_W*cnu_rw_group_q+:ROW_RAM_W];

  // Row data: min1, min2 and index of every check, 16 lanes per word
  tkn_ram_1r1w #(
      .DEPTH (ROW_RAM_DEPTH),
      .WIDTH (ROW_RAM_W),
      .ADDR_W(ROW_ADDR_W)
  ) u_row_ram (
      .clk    (clk),
      .wr_en  (cnu_rw_active_q),
      .wr_addr({cnu_rw_layer_q, cnu_rw_group_q}),
      .wr_data(cnu_row_wr_data),
      .rd_en  (cnu_pf_active_q),
      .rd_addr({cnu_pf_layer_q, cnu_pf_group_q}),
      .rd_data(cnu_row_rd_data)
  );

  // Edge signs: the sign of every stored check message, read with the APP word
  tkn_ram_1r1w #(
      .DEPTH (TKN_CODE_EDGES),
      .WIDTH (TKN_Z),
      .ADDR_W(EDGE_W)
  ) u_sign_ram (
      .clk    (clk),
      .wr_en  (lsd_cnu_wr_en_s3),
      .wr_addr(lsd_cnu_wr_edge_s3),
      .wr_data(cnu_edge_sign_s3),
      .rd_en  (lsd_cnu_rd_en_s0),
      .rd_addr(lsd_cnu_rd_edge_s0),
      .rd_data(cnu_sign_s1)
  );

  // Register the signs to store
  always @(posedge clk) begin
    cnu_edge_sign_s3 <= cnu_edge_sign_s2;
  end

  // Check lanes, 16 to a group, so that each group buffers its own controls.
  // The read signs go to the groups as late macro data, and each group
  // registers them with its own copies of the s2 tags.
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam [GROUP_W-1:0] GROUP_INDEX = group;

      tkn_cnu_lanes #(
          .LANES(GROUP_LANES)
      ) u_lanes (
          .clk                (clk),
          .rst_n              (rst_n),
          .cnu_clear          (lsd_cnu_start),
          .cnu_copy           (cnu_copy),
          .cnu_clear_next     (cnu_zero_next),
          .cnu_load_next      (cnu_pf_load_q && cnu_pf_load_group_q == GROUP_INDEX),
          .cnu_row_in         (cnu_row_rd_data),
          .cnu_rd_pos_s1      (lsd_cnu_rd_pos_s1),
          .cnu_rd_sign_s1     (cnu_sign_s1[GROUP_LANES*group+:GROUP_LANES]),
          .cnu_rd_msg_s2      (cnu_lsd_rd_msg_s2[MSG_W*GROUP_LANES*group+:MSG_W*GROUP_LANES]),
          .cnu_rd_valid_s3    (lsd_cnu_rd_valid_s3),
          .cnu_rd_first_s3    (lsd_cnu_rd_first_s3),
          .cnu_rd_last_s3     (lsd_cnu_rd_last_s3),
          .cnu_rd_pos_s3      (lsd_cnu_rd_pos_s3),
          .cnu_rd_set_s3      (lsd_cnu_rd_set_s3),
          .cnu_rd_v2c_s3      (lsd_cnu_rd_v2c_s3[Q_W*GROUP_LANES*group+:Q_W*GROUP_LANES]),
          .cnu_wr_pos_s1      (lsd_cnu_wr_pos_s1),
          .cnu_wr_set_s1      (lsd_cnu_wr_set_s1),
          .cnu_wr_sign_s1     (lsd_cnu_wr_sign_s1[GROUP_LANES*group+:GROUP_LANES]),
          .cnu_wr_msg_s2      (cnu_lsd_wr_msg_s2[MSG_W*GROUP_LANES*group+:MSG_W*GROUP_LANES]),
          .cnu_wr_edge_sign_s2(cnu_edge_sign_s2[GROUP_LANES*group+:GROUP_LANES]),
          .cnu_row_out        (cnu_row_out[ROW_RAM_W*group+:ROW_RAM_W])
      );
    end
  endgenerate

endmodule
