// Scrambler keystream generator

module tkn_scr_lfsr (
    clk,
    rst_n,
    load,
    seed_cw,
    seed_row,
    advance,
    keystream
);

  input wire clk;
  input wire rst_n;
  input wire load;
  input wire [2:0] seed_cw;
  input wire [23:0] seed_row;
  input wire advance;
  output wire [15:0] keystream;

  localparam STATE_W = 31;
  localparam WORD_W = 16;
  localparam TAP = 27;
  localparam [3:0] SEED_TAIL = 4'b1011;
  localparam [STATE_W-1:0] RESET_STATE = {{(STATE_W - 4) {1'b0}}, SEED_TAIL};

  reg  [STATE_W-1:0] lfsr_state;
  wire [STATE_W-1:0] lfsr_seed;
  wire [STATE_W-1:0] lfsr_state_advanced;
  wire [ WORD_W-1:0] lfsr_feedback;

  assign lfsr_seed = {seed_cw, seed_row, SEED_TAIL};

  // Sixteen steps at once. Step t outputs state[30-t] and shifts in
  // state[30-t] ^ state[27-t], and every tap stays inside the current state
  // because the word is shorter than the register.
  genvar step;
  generate
    for (step = 0; step < WORD_W; step = step + 1) begin : g_step
      assign keystream[step] = lfsr_state[STATE_W-1-step];
      assign lfsr_feedback[WORD_W-1-step] = lfsr_state[STATE_W-1-step] ^ lfsr_state[TAP-step];
    end
  endgenerate

  assign lfsr_state_advanced = {lfsr_state[STATE_W-WORD_W-1:0], lfsr_feedback};

  // Load wins over advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_state <= RESET_STATE;
    end else if (load) begin
      lfsr_state <= lfsr_seed;
    end else if (advance) begin
      lfsr_state <= lfsr_state_advanced;
    end
  end

endmodule
