// Both versions of cd_trn side by side: the partner's spare flag must agree
// whenever a partner request is held, the only time it is read
module m51_check;
  wire have;
  wire spare_gold;
  wire spare_gate;

  equiv u_equiv (
      .prt_req_have_gold(have),
      .prt_spare_gold   (spare_gold),
      .prt_spare_gate   (spare_gate)
  );

  always @* begin
    if (have) assert (spare_gold == spare_gate);
  end
endmodule
