// Receive side of cd_stm_raw: the beats in the raw queue are those of the
// flits in the status FIFO less the beats already read out, plus the flit
// still arriving
module m175_raw;
  wire [4:0] stored;
  wire       head;
  wire [1:0] flits;
  wire       flits_full;
  wire       flits_empty;
  wire [1:0] in_beat;
  wire [1:0] out_beat;

  cd_stm_raw u_raw (
      .\u_rx_fifo.rawq_stored (stored),
      .\u_rx_fifo.rawq_head (head),
      .\u_rx_stat.fifo_count (flits),
      .\u_rx_stat.fifo_full (flits_full),
      .\u_rx_stat.fifo_empty (flits_empty),
      .rrx_in_beat(in_beat),
      .rrx_out_beat(out_beat)
  );

  always @* begin
    assert ({1'b0, stored} + {5'd0, head} + {4'd0, out_beat} ==
            {2'd0, flits, 2'd0} + {4'd0, in_beat});
    assert (flits <= 2'd2);
    assert (flits_full == (flits == 2'd2));
    assert (flits_empty == (flits == 2'd0));
    assert (flits != 2'd0 || out_beat == 2'd0);
    assert ({1'b0, stored} + {5'd0, head} < 6'd16);
  end
endmodule
