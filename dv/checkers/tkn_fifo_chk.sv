// FIFO checker

module tkn_fifo_chk #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Reset closes both ports
  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |-> !in_ready && !out_valid)
  else $error("tkn_fifo_chk: port open during reset");

  // Fill level bounds
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("tkn_fifo_chk: count %0d above depth %0d", count, DEPTH);

  // Flags follow the fill level
  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> int'(count) != DEPTH)
  else $error("tkn_fifo_chk: ready while full");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && int'(count) != DEPTH |-> in_ready)
  else $error("tkn_fifo_chk: not ready with room");

  a_valid_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("tkn_fifo_chk: out_valid does not match count %0d", count);

  // Fill level moves by push minus pop
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("tkn_fifo_chk: count step wrong");

  // Output holds until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("tkn_fifo_chk: output dropped or changed before it was taken");

  // Reference queue, oldest entry in the low bits
  logic [DEPTH*WIDTH-1:0] ref_data;
  logic [DEPTH*WIDTH-1:0] ref_shifted;
  logic [COUNT_W-1:0] ref_count;
  logic [COUNT_W-1:0] ref_kept;

  assign ref_shifted = pop ? (ref_data >> WIDTH) : ref_data;
  assign ref_kept = pop ? ref_count - 1'b1 : ref_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_data  <= '0;
      ref_count <= '0;
    end else begin
      ref_data  <= ref_shifted;
      ref_count <= ref_kept + COUNT_W'(push);
      for (int position = 0; position < DEPTH; position++) begin
        if (push && ref_kept == COUNT_W'(position)) begin
          ref_data[position*WIDTH+:WIDTH] <= in_data;
        end
      end
    end
  end

  // Data leave in the order they entered, none lost or repeated
  a_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) count == ref_count)
  else $error("tkn_fifo_chk: count %0d, reference queue holds %0d", count, ref_count);

  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == ref_data[WIDTH-1:0])
  else $error("tkn_fifo_chk: output data out of order");

  // Cover full and simultaneous push and pop
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(count) == DEPTH);

  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule
