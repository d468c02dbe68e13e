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

  reg  [STATE_W-1:0] state;
  wire [STATE_W-1:0] seed;
  wire [STATE_W-1:0] state_advanced;
  wire [ WORD_W-1:0] feedback;

  assign seed = {seed_cw, seed_row, SEED_TAIL};

  // Sixteen steps at once. Step t outputs state[30-t] and shifts in
  // state[30-t] ^ state[27-t], and every tap stays inside the current state
  // because the word is shorter than the register.
  genvar step;
  generate
    for (step = 0; step < WORD_W; step = step + 1) begin : g_step
      assign keystream[step] = state[STATE_W-1-step];
      assign feedback[WORD_W-1-step] = state[STATE_W-1-step] ^ state[TAP-step];
    end
  endgenerate

  assign state_advanced = {state[STATE_W-WORD_W-1:0], feedback};

  // Load wins over advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RESET_STATE;
    end else if (load) begin
      state <= seed;
    end else if (advance) begin
      state <= state_advanced;
    end
  end

endmodule
