// C2V message of one edge, expanded to the variable domain
module brd_vnu_expand
  import brd_pkg::*;
(
    input  c2v_t         message,
    input  gf_t          coef,
    output msg_t [Q-1:0] value
);

  msg_t [Q-1:0] delta;

  assign delta[0] = '0;
  assign delta[Q-1:1] = message.rel;

  always_comb begin
    for (int x = 0; x < Q; x++) begin
      value[x] = delta[gf_mul(coef, gf_t'(x))^message.hd];
    end
  end

endmodule
