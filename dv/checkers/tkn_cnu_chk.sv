// Check-node lanes checker

module tkn_cnu_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       copy,
    input logic       zero_next,
    input logic       pf_active,
    input logic [2:0] pf_group,
    input logic       pf_load,
    input logic       fin_event,
    input logic [3:0] fin_layer,
    input logic       rw_active,
    input logic [2:0] rw_group,
    input logic       rd_en_s0,
    input logic       wr_en_s3,
    input logic [9:0] rd_edge_s0,
    input logic [9:0] wr_edge_s3
);

  localparam int EDGES = 551;
  localparam int LAYERS = 15;

  // Row data: the next layer's prefetch ends before the layer is needed
  a_copy_after_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) copy |-> !pf_active && !pf_load)
  else $error("tkn_cnu_chk: layer change while its row data is still being fetched");

  a_prefetch_whole :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      pf_active && pf_group == 3'd0 |=> pf_active && pf_group == 3'd1)
  else $error("tkn_cnu_chk: prefetch broken off");

  a_zero_without_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) zero_next |-> copy)
  else $error("tkn_cnu_chk: buffer cleared outside a layer change");

  // Row data write-back of one layer ends before the next layer finishes
  a_row_write_whole :
  assert property (@(posedge clk) disable iff (!rst_n) fin_event |-> !rw_active || rw_group == 3'd7)
  else $error("tkn_cnu_chk: layer finished while the previous row data is being written");

  a_fin_layer_range :
  assert property (@(posedge clk) disable iff (!rst_n) fin_event |-> int'(fin_layer) < LAYERS)
  else $error("tkn_cnu_chk: finished layer %0d out of range", fin_layer);

  // Edge signs: addresses inside the array, and no read of an edge being written
  a_sign_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en_s0 |-> int'(rd_edge_s0) < EDGES)
  else $error("tkn_cnu_chk: edge %0d out of range", rd_edge_s0);

  a_sign_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en_s3 |-> int'(wr_edge_s3) < EDGES)
  else $error("tkn_cnu_chk: edge %0d out of range", wr_edge_s3);

  c_prefetch :
  cover property (@(posedge clk) disable iff (!rst_n) pf_active && pf_group == 3'd7);

  c_zero_next :
  cover property (@(posedge clk) disable iff (!rst_n) zero_next);

endmodule

// One check lane: the running minima stay ordered and the results are in range
module tkn_cnu_lane_chk (
    input logic       clk,
    input logic       valid_s3,
    input logic       last_s3,
    input logic [4:0] min1_next,
    input logic [4:0] min2_next,
    input logic [5:0] index_next,
    input logic [5:0] pos_s3,
    input logic [3:0] min1_scaled,
    input logic [3:0] min2_scaled
);

  localparam int MAX_DEGREE = 38;

  // The lane has no reset; its controls come from reset flops, which hold
  // random values until the first clock edge
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  a_minima_ordered :
  assert property (@(posedge clk) started && valid_s3 |-> min1_next <= min2_next)
  else $error("tkn_cnu_lane_chk: min1 %0d above min2 %0d", min1_next, min2_next);

  a_index_seen :
  assert property (@(posedge clk) started && valid_s3 |-> index_next <= pos_s3 && int'(index_next) < MAX_DEGREE)
  else $error("tkn_cnu_lane_chk: index %0d after position %0d", index_next, pos_s3);

  a_scaled_ordered :
  assert property (@(posedge clk) started && valid_s3 && last_s3 |-> min1_scaled <= min2_scaled)
  else $error("tkn_cnu_lane_chk: scaled minima out of order");

endmodule

bind tkn_cnu tkn_cnu_chk u_cnu_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (lsd_cnu_start),
    .copy      (cnu_copy),
    .zero_next (cnu_zero_next),
    .pf_active (cnu_pf_active_q),
    .pf_group  (cnu_pf_group_q),
    .pf_load   (cnu_pf_load_q),
    .fin_event (lsd_cnu_rd_valid_s3 && lsd_cnu_rd_last_s3),
    .fin_layer (lsd_cnu_rd_layer_s3),
    .rw_active (cnu_rw_active_q),
    .rw_group  (cnu_rw_group_q),
    .rd_en_s0  (lsd_cnu_rd_en_s0),
    .wr_en_s3  (lsd_cnu_wr_en_s3),
    .rd_edge_s0(lsd_cnu_rd_edge_s0),
    .wr_edge_s3(lsd_cnu_wr_edge_s3)
);

bind tkn_cnu_lane tkn_cnu_lane_chk u_lane_chk (
    .clk        (clk),
    .valid_s3   (cnu_rd_valid_s3),
    .last_s3    (cnu_rd_last_s3),
    .min1_next  (cnu_min1_next),
    .min2_next  (cnu_min2_next),
    .index_next (cnu_index_next),
    .pos_s3     (cnu_rd_pos_s3),
    .min1_scaled(cnu_min1_scaled),
    .min2_scaled(cnu_min2_scaled)
);
