// Syndrome row reads after reset

module tkn_bfd_rows_prop (
    clk,
    rst_n,
    cbm_bfd_start,
    cbm_bfd_copy,
    cbm_bfd_weight,
    ing_bfd_syn,
    reg_bf_thr,
    cbm_bfd_rx_rd_data,
    cbm_bfd_dec_rd_data
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer LANES = TKN_CODE_MAX_COL_DEG;
  localparam integer SEL_W = LANES * TKN_ROWS;
  localparam integer THR_TABLE_W = TKN_THR_ENTRIES * TKN_THR_ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire cbm_bfd_start;
  input wire cbm_bfd_copy;
  input wire [TKN_WEIGHT_W-1:0] cbm_bfd_weight;
  input wire [TKN_SYN_BITS-1:0] ing_bfd_syn;
  input wire [THR_TABLE_W-1:0] reg_bf_thr;
  input wire [TKN_Z-1:0] cbm_bfd_rx_rd_data;
  input wire [TKN_Z-1:0] cbm_bfd_dec_rd_data;

  // Decoder states of tkn_bfd
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_DONE = 3'd4;

  reg started = 1'b0;
  reg [TKN_ROWS-1:0] rows_written;
  wire [SEL_W-1:0] sel_written;
  wire [TKN_ROWS-1:0] rows_load;
  wire [TKN_ROWS-1:0] rows_clear;
  wire rows_pending;

  genvar lane;
  genvar row;

  tkn_bfd u_bfd (
      .clk                (clk),
      .rst_n              (rst_n),
      .cbm_bfd_start      (cbm_bfd_start),
      .cbm_bfd_copy       (cbm_bfd_copy),
      .cbm_bfd_weight     (cbm_bfd_weight),
      .ing_bfd_syn        (ing_bfd_syn),
      .reg_bf_thr         (reg_bf_thr),
      .bfd_busy           (),
      .bfd_cbm_rx_rd_en   (),
      .bfd_cbm_rx_rd_col  (),
      .cbm_bfd_rx_rd_data (cbm_bfd_rx_rd_data),
      .bfd_cbm_dec_rd_en  (),
      .bfd_cbm_dec_rd_col (),
      .cbm_bfd_dec_rd_data(cbm_bfd_dec_rd_data),
      .bfd_cbm_dec_wr_en  (),
      .bfd_cbm_dec_wr_col (),
      .bfd_cbm_dec_wr_data(),
      .bfd_cbm_done       (),
      .bfd_cbm_done_ok    (),
      .bfd_cbm_done_iters (),
      .bfd_cbm_done_corr  ()
  );

  // Start from a reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Track the rows loaded or cleared since the last reset
  generate
    for (row = 0; row < TKN_ROWS; row = row + 1) begin : g_row
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rows_written[row] <= 1'b0;
        end else if (u_bfd.u_loop.g_write[row].u_row.bfd_load_q ||
                     u_bfd.u_loop.g_write[row].u_row.bfd_clear_q) begin
          rows_written[row] <= 1'b1;
        end
      end

      assign rows_load[row]  = u_bfd.u_loop.g_write[row].u_row.bfd_load_q;
      assign rows_clear[row] = u_bfd.u_loop.g_write[row].u_row.bfd_clear_q;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign sel_written[lane*TKN_ROWS+row] = rows_written[row];
      end
    end
  endgenerate

  assign rows_pending = (&rows_load) || (&rows_clear);

  // Check that a row is selected only once it has been written. A selected
  // row is read into its lane and written back, so every row value that the
  // decoder uses derives from the syndrome of a start, never from the state
  // left by reset.
  always @(*) begin
    if (started) assert ((u_bfd.bfd_sel_s3 & ~sel_written) == {SEL_W{1'b0}});
  end

  // Check the sequencing facts that make the check inductive
  always @(*) begin
    if (started) begin
      assert (u_bfd.bfd_state_q <= ST_DONE);
      assert (u_bfd.bfd_valid_s0 == (u_bfd.bfd_state_q == ST_RUN));
      assert (u_bfd.bfd_busy_q == (u_bfd.bfd_state_q != ST_IDLE));
      assert (rows_load == {TKN_ROWS{rows_load[0]}});
      assert (rows_clear == {TKN_ROWS{rows_clear[0]}});
      assert (rows_written == {TKN_ROWS{rows_written[0]}});
      assert (!(u_bfd.bfd_state_q == ST_IDLE || u_bfd.bfd_state_q == ST_DONE) ||
              !(u_bfd.bfd_valid_s1 || u_bfd.bfd_valid_s2 || u_bfd.bfd_valid_s3));
      assert (!u_bfd.bfd_busy_q || (&rows_written) || rows_pending);
      assert (!(u_bfd.bfd_valid_s1 || u_bfd.bfd_valid_s2 || u_bfd.bfd_valid_s3) || (&rows_written));
      assert (u_bfd.bfd_sel_s3 == {SEL_W{1'b0}} || u_bfd.bfd_valid_s3);
    end
  end

endmodule
