// Soft step queue, soft starts and soft ends
module tkn_rrs_softq (
    clk,
    rst_n,
    push_valid,
    push_ctx,
    head_valid,
    head_ctx,
    head_offer,
    head_more,
    head_code,
    lad_soft_valid,
    soft_lad_ready,
    soft_start,
    soft_lad_done_valid,
    soft_lad_done_ctx,
    soft_lad_done_cw,
    soft_lad_done_kind,
    soft_lad_done_iters,
    soft_lad_done_corr,
    soft_lad_done_missing,
    soft_lad_done_bus_err,
    soft_lad_done_reads,
    soft_lad_done_fail,
    end_valid,
    end_take,
    end_ctx,
    end_cw,
    end_kind,
    end_iters,
    end_corr,
    end_missing,
    end_bus_err,
    end_reads,
    end_fail,
    soft_tag_code,
    softq_busy
);

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [RRS_CTX_W-1:0] push_ctx;
  output wire head_valid;
  output wire [RRS_CTX_W-1:0] head_ctx;
  input wire head_offer;
  input wire head_more;
  input wire [TKN_CODE_W-1:0] head_code;
  output wire lad_soft_valid;
  input wire soft_lad_ready;
  output wire soft_start;
  input wire soft_lad_done_valid;
  input wire [RRS_CTX_W-1:0] soft_lad_done_ctx;
  input wire [TKN_CW_W-1:0] soft_lad_done_cw;
  input wire [TKN_SOFT_RES_W-1:0] soft_lad_done_kind;
  input wire [TKN_ITER_W-1:0] soft_lad_done_iters;
  input wire [TKN_CORR_W-1:0] soft_lad_done_corr;
  input wire soft_lad_done_missing;
  input wire soft_lad_done_bus_err;
  input wire [TKN_READS_W-1:0] soft_lad_done_reads;
  input wire soft_lad_done_fail;
  output reg end_valid;
  input wire end_take;
  output reg [RRS_CTX_W-1:0] end_ctx;
  output reg [TKN_CW_W-1:0] end_cw;
  output reg [TKN_SOFT_RES_W-1:0] end_kind;
  output reg [TKN_ITER_W-1:0] end_iters;
  output reg [TKN_CORR_W-1:0] end_corr;
  output reg end_missing;
  output reg end_bus_err;
  output reg [TKN_READS_W-1:0] end_reads;
  output reg end_fail;
  output reg [TKN_CODE_W-1:0] soft_tag_code;
  output wire softq_busy;

  wire rrs_in_ready;
  wire [3:0] rrs_count;
  reg rrs_running;

  // Contexts queue in the order they reach the soft step
  tkn_fifo #(
      .WIDTH(RRS_CTX_W),
      .DEPTH(TKN_RCTX)
  ) u_soft_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (rrs_in_ready),
      .in_data  (push_ctx),
      .out_valid(head_valid),
      .out_ready(head_valid && !head_more),
      .out_data (head_ctx),
      .count    (rrs_count)
  );

  // The head context offers its prepared codeword. A start is offered only while no
  // sequence runs and no end waits, so an end can never withdraw an offered start.
  assign lad_soft_valid = head_valid && head_offer && !rrs_running && !end_valid;
  assign soft_start = lad_soft_valid && soft_lad_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_running   <= 1'b0;
      soft_tag_code <= TKN_CODE_DEFAULT;
      end_valid     <= 1'b0;
      end_ctx       <= {RRS_CTX_W{1'b0}};
      end_cw        <= {TKN_CW_W{1'b0}};
      end_kind      <= TKN_SOFT_NO_DECODE;
      end_iters     <= {TKN_ITER_W{1'b0}};
      end_corr      <= {TKN_CORR_W{1'b0}};
      end_missing   <= 1'b0;
      end_bus_err   <= 1'b0;
      end_reads     <= {TKN_READS_W{1'b0}};
      end_fail      <= 1'b0;
    end else begin
      if (soft_start) begin
        rrs_running   <= 1'b1;
        soft_tag_code <= head_code;
      end
      if (soft_lad_done_valid) begin
        rrs_running <= 1'b0;
        end_valid   <= 1'b1;
        end_ctx     <= soft_lad_done_ctx;
        end_cw      <= soft_lad_done_cw;
        end_kind    <= soft_lad_done_kind;
        end_iters   <= soft_lad_done_iters;
        end_corr    <= soft_lad_done_corr;
        end_missing <= soft_lad_done_missing;
        end_bus_err <= soft_lad_done_bus_err;
        end_reads   <= soft_lad_done_reads;
        end_fail    <= soft_lad_done_fail;
      end else if (end_take) begin
        end_valid <= 1'b0;
      end
    end
  end

  assign softq_busy = head_valid || rrs_running || end_valid;

  wire rrs_unused_softq;
  assign rrs_unused_softq = ^{rrs_in_ready, rrs_count};

endmodule
