// SQ claim cover points

module mbo_qctx_sq_cov
  import mbo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               valid_s2,
    input logic [        2:0] kind_s2,
    input logic [CLAIM_W-1:0] limit_s2,
    input logic [CLAIM_W-1:0] count_s2,
    input logic [ QPTR_W-1:0] size_m1_s2,
    input logic [ QPTR_W-1:0] tail_s2,
    input logic [ QPTR_W-1:0] fetch_s2
);

  localparam int SQE_PER_PAGE = 4096 / SQE_BYTES;

  // Bound of a claim
  typedef enum logic [2:0] {
    BOUND_LIMIT,
    BOUND_RING_END,
    BOUND_PAGE_END,
    BOUND_TAIL,
    BOUND_EMPTY
  } bound_e;

  int     to_end;
  int     to_page;
  int     to_tail;
  bound_e bound;
  logic   claim;
  logic   wrap;

  assign claim = valid_s2 && kind_s2 == SQOP_CLAIM;
  assign wrap  = count_s2 != '0 && int'(count_s2) == to_end;

  always_comb begin
    to_end  = int'(size_m1_s2) + 1 - int'(fetch_s2);
    to_page = SQE_PER_PAGE - (int'(fetch_s2) % SQE_PER_PAGE);
    to_tail = (tail_s2 >= fetch_s2) ? int'(tail_s2) - int'(fetch_s2) : FETCH_MAX_ENTRIES;
    if (count_s2 == '0) begin
      bound = BOUND_EMPTY;
    end else if (count_s2 == limit_s2) begin
      bound = BOUND_LIMIT;
    end else if (int'(count_s2) == to_end && to_end <= to_page) begin
      bound = BOUND_RING_END;
    end else if (int'(count_s2) == to_page) begin
      bound = BOUND_PAGE_END;
    end else begin
      bound = BOUND_TAIL;
    end
  end

  covergroup cg_sq_claim @(posedge clk iff (rst_n && claim));
    cp_bound: coverpoint bound {
      bins limit = {BOUND_LIMIT};
      bins ring_end = {BOUND_RING_END};
      bins page_end = {BOUND_PAGE_END};
      bins tail = {BOUND_TAIL};
      bins empty = {BOUND_EMPTY};
    }
    cp_count: coverpoint count_s2 {bins entries[] = {[1 : FETCH_MAX_ENTRIES]};}
    cp_wrap: coverpoint wrap {bins wrap = {1'b1};}
  endgroup

  cg_sq_claim u_sq_claim = new;

endmodule
