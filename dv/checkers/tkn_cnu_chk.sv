// Check-node lanes checker

module tkn_cnu_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         start,
    input logic         copy,
    input logic         zero_next,
    input logic         pf_active,
    input logic [  2:0] pf_group,
    input logic         pf_load,
    input logic         fin_event,
    input logic [  3:0] fin_layer,
    input logic         rw_active,
    input logic [  2:0] rw_group,
    input logic         rd_en_s0,
    input logic         wr_en_s3,
    input logic [  9:0] rd_edge_s0,
    input logic [  9:0] wr_edge_s3,
    input logic [223:0] row_wr_data
);

  localparam int EDGES = 551;
  localparam int LAYERS = 15;
  localparam int GROUP_LANES = 16;
  localparam int ROW_W = 14;
  localparam int MAX_DEGREE = 37;

  // Every row data word written holds ordered minima and an edge position of the layer
  function automatic bit row_word_ok(logic [223:0] word);
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      logic [ROW_W-1:0] row;
      row = word[ROW_W*lane+:ROW_W];
      if (row[3:0] > row[7:4] || int'(row[13:8]) >= MAX_DEGREE) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_row_data_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) rw_active |-> row_word_ok(row_wr_data))
  else $error("tkn_cnu_chk: row data with min1 above min2 or an index past the layer");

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

bind tkn_cnu tkn_cnu_chk u_cnu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (lsd_cnu_start),
    .copy       (cnu_copy),
    .zero_next  (cnu_zero_next),
    .pf_active  (cnu_pf_active_q),
    .pf_group   (cnu_pf_group_q),
    .pf_load    (cnu_pf_load_q),
    .fin_event  (lsd_cnu_rd_valid_s3 && lsd_cnu_rd_last_s3),
    .fin_layer  (lsd_cnu_rd_layer_s3),
    .rw_active  (cnu_rw_active_q),
    .rw_group   (cnu_rw_group_q),
    .rd_en_s0   (lsd_cnu_rd_en_s0),
    .wr_en_s3   (lsd_cnu_wr_en_s3),
    .rd_edge_s0 (lsd_cnu_rd_edge_s0),
    .wr_edge_s3 (lsd_cnu_wr_edge_s3),
    .row_wr_data(cnu_row_wr_data)
);
