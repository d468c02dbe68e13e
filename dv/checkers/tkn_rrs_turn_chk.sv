// Recovery engine turn checker

module tkn_rrs_turn_chk #(
    parameter int REQS  = 14,
    parameter int REQ_W = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] rr_cand,
    input logic [REQS-1:0] rsv_cand,
    input logic            alloc_go,
    input logic            alloc_valid,
    input logic            pick_go,
    input logic [REQ_W-1:0] pick,
    input logic            rsv_go,
    input logic [REQ_W-1:0] rsv,
    input logic            rsv_live,
    input logic            cpl_busy,
    input logic            valid_s2,
    input logic [REQ_W-1:0] src_s2,
    input logic            cpl_valid,
    input logic            cpl_push,
    input logic            cpl_take
);

  // A waiting request sees every other request of its class served once at most
  localparam int TURNS = REQS - 1;

  logic rr_lost;
  logic rsv_lost;
  int rr_passed[REQS];
  int rsv_passed[REQS];
  logic turns_ok;

  assign rr_lost  = rr_cand != '0 && !alloc_go && !rsv_go && !pick_go;
  assign rsv_lost = rsv_live && !cpl_busy && !alloc_valid && !rsv_go;

  // Count the services of others while each request waits in its class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int req = 0; req < REQS; req++) begin
        rr_passed[req]  <= 0;
        rsv_passed[req] <= 0;
      end
    end else begin
      for (int req = 0; req < REQS; req++) begin
        if (!rr_cand[req] || (valid_s2 && src_s2 == REQ_W'(req))) begin
          rr_passed[req] <= 0;
        end else if (pick_go && pick != REQ_W'(req) && rr_passed[req] < 15) begin
          rr_passed[req] <= rr_passed[req] + 1;
        end
        if (!rsv_cand[req] || (valid_s2 && src_s2 == REQ_W'(req))) begin
          rsv_passed[req] <= 0;
        end else if (rsv_go && rsv != REQ_W'(req) && rsv_passed[req] < 15) begin
          rsv_passed[req] <= rsv_passed[req] + 1;
        end
      end
    end
  end

  always_comb begin
    turns_ok = 1'b1;
    for (int req = 0; req < REQS; req++) begin
      if (rr_passed[req] > TURNS || rsv_passed[req] > TURNS) turns_ok = 1'b0;
    end
  end

  a_turns :
  assert property (@(posedge clk) disable iff (!rst_n) turns_ok)
  else $error("tkn_rrs_turn_chk: a waiting event passed over more than %0d times", TURNS);

  // A turn is lost for one cycle at most, to the context of the event in s2
  a_turn_length :
  assert property (@(posedge clk) disable iff (!rst_n) rr_lost |=> !rr_lost)
  else $error("tkn_rrs_turn_chk: rotation idle for two cycles with events waiting");

  a_reserved_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_lost |=> !rsv_lost)
  else $error("tkn_rrs_turn_chk: reserved event idle for two cycles with the register free");

  // The completion register is never overwritten
  a_cpl_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_s2 && cpl_push && cpl_valid && !cpl_take))
  else $error("tkn_rrs_turn_chk: completion record pushed over a full register");

endmodule
