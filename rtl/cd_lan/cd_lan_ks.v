// Lane scrambler keystream for one 32-bit word, x^23 + x^18 + 1

module cd_lan_ks #(
    parameter integer STATE_W = 23,
    parameter integer WORD_W  = 32
) (
    input  wire [STATE_W-1:0] state,
    output reg  [ WORD_W-1:0] keystream,
    output reg  [STATE_W-1:0] state_next
);

  localparam integer TAP_HIGH = 22;
  localparam integer TAP_LOW = 17;

  reg     [STATE_W-1:0] ks_state;
  reg                   ks_bit;
  integer               i;

  // Word bit 0 is scrambled first
  always @(*) begin
    ks_state  = state;
    keystream = {WORD_W{1'b0}};
    for (i = 0; i < WORD_W; i = i + 1) begin
      ks_bit       = ks_state[TAP_HIGH] ^ ks_state[TAP_LOW];
      keystream[i] = ks_bit;
      ks_state     = {ks_state[STATE_W-2:0], ks_bit};
    end
    state_next = ks_state;
  end

endmodule
