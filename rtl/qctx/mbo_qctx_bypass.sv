// Queue context bypass

module mbo_qctx_bypass
  import mbo_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             valid_s1,
    input  logic [ GQ_W-1:0] gq_s1,
    input  logic             valid_s2,
    input  logic [ GQ_W-1:0] gq_s2,
    input  logic             valid_s3,
    input  logic [ GQ_W-1:0] gq_s3,
    input  logic             valid_s4,
    input  logic [ GQ_W-1:0] gq_s4,
    input  logic [WIDTH-1:0] read_ctx_s2,
    input  logic [WIDTH-1:0] ctx_s3,
    input  logic [WIDTH-1:0] ctx_s4,
    input  logic [WIDTH-1:0] ctx_s5,
    output logic [WIDTH-1:0] ctx_s2
);

  logic s3_hit_s2;
  logic s4_hit_s2;
  logic s5_hit_s2;

  // Match one stage early
  // The operations now in S2, S3 and S4 are the ones S3, S4 and S5 will hold when this
  // operation reaches S2, so only the match bits reach S2.
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      s3_hit_s2 <= valid_s2 && gq_s2 == gq_s1;
      s4_hit_s2 <= valid_s3 && gq_s3 == gq_s1;
      s5_hit_s2 <= valid_s4 && gq_s4 == gq_s1;
    end
  end

  // Take the youngest matching write
  always_comb begin
    if (s3_hit_s2) begin
      ctx_s2 = ctx_s3;
    end else if (s4_hit_s2) begin
      ctx_s2 = ctx_s4;
    end else if (s5_hit_s2) begin
      ctx_s2 = ctx_s5;
    end else begin
      ctx_s2 = read_ctx_s2;
    end
  end

endmodule
