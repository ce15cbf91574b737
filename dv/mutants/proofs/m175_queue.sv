// rawq_in_ready of both versions of cd_stm_rawq with their flops cut open,
// from any state with fewer than 16 words in all. The head flop is also named
// after rawq_out_valid, so both of its ports take the same value.
module m175_queue;
  wire [4:0] stored;
  wire       head;

  miter u_miter (
      .\in_rawq_stored.q (stored),
      .\in_rawq_head.q (head),
      .\in_rawq_out_valid.q (head)
  );

  always @* assume ({1'b0, stored} + {5'd0, head} < 6'd16);
endmodule
