// Coefficient exponent (a + b * row) mod 15 in five stages. Residues mod 15
// come from folding nibbles, because 16 = 1 mod 15.
module brd_term_exponent
  import brd_pkg::*;
(
    input  logic       clk,
    input  logic [4:0] stage_en,
    input  row_t       row_s0,
    input  logic [3:0] exp_a_s0,
    input  logic [3:0] exp_b_s0,
    output logic [3:0] exponent_s5
);

  localparam int FOLD_W = 12;

  logic [FOLD_W-1:0] row_wide_s0;
  logic [5:0] row_sum_s1;
  logic [3:0] exp_a_s1;
  logic [3:0] exp_b_s1;
  logic [4:0] row_fold_s1;
  logic [3:0] row_mod_s2;
  logic [3:0] exp_a_s2;
  logic [3:0] exp_b_s2;
  logic [7:0] product_s3;
  logic [3:0] exp_a_s3;
  logic [5:0] sum_s4;
  logic [4:0] sum_fold_s4;

  assign row_wide_s0 = FOLD_W'(row_s0);

  // Row nibbles
  always_ff @(posedge clk) begin
    if (stage_en[0]) begin
      row_sum_s1 <= 6'(row_wide_s0[3:0]) + 6'(row_wide_s0[7:4]) + 6'(row_wide_s0[11:8]);
      exp_a_s1   <= exp_a_s0;
      exp_b_s1   <= exp_b_s0;
    end
  end

  // Row mod 15
  assign row_fold_s1 = 5'(row_sum_s1[3:0]) + 5'(row_sum_s1[5:4]);

  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      row_mod_s2 <= (row_fold_s1 >= 5'd15) ? 4'(row_fold_s1 - 5'd15) : row_fold_s1[3:0];
      exp_a_s2   <= exp_a_s1;
      exp_b_s2   <= exp_b_s1;
    end
  end

  // Step times row
  always_ff @(posedge clk) begin
    if (stage_en[2]) begin
      product_s3 <= 8'(exp_b_s2) * 8'(row_mod_s2);
      exp_a_s3   <= exp_a_s2;
    end
  end

  // Base added, product folded
  always_ff @(posedge clk) begin
    if (stage_en[3]) begin
      sum_s4 <= 6'(product_s3[3:0]) + 6'(product_s3[7:4]) + 6'(exp_a_s3);
    end
  end

  assign sum_fold_s4 = 5'(sum_s4[3:0]) + 5'(sum_s4[5:4]);

  always_ff @(posedge clk) begin
    if (stage_en[4]) begin
      exponent_s5 <= (sum_fold_s4 >= 5'd15) ? 4'(sum_fold_s4 - 5'd15) : sum_fold_s4[3:0];
    end
  end

endmodule
