// List cache lookup cover points

module mbo_prp_list_cov
  import mbo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       lookup_valid,
    input logic       lookup_go,
    input logic       lookup_ok,
    input logic [1:0] lookup_status,
    input logic [1:0] lookup_bank,
    input logic       lookup_blocked,
    input logic [2:0] lookup_hit,

    input logic issue_valid,
    input logic issue_chain,
    input logic issue_with_chain,
    input logic issue_chained_page,
    input logic issue_last_group,
    input logic issue_lead,

    input logic release_valid,
    input logic release_error
);

  localparam logic [3:0] RESULT_HIT = {2'b11, CHUNK_OK};
  localparam logic [3:0] RESULT_CLOSED = {2'b10, CHUNK_CLOSED};
  localparam logic [3:0] RESULT_ERROR = {2'b10, CHUNK_ERROR};
  localparam logic [3:0] RESULT_WAIT = {2'b00, CHUNK_OK};

  logic [3:0] lookup_result;

  assign lookup_result = {lookup_go, lookup_ok, lookup_status};

  // Lookups
  covergroup cg_list_lookup @(posedge clk iff (rst_n && lookup_valid));
    cp_result: coverpoint lookup_result {
      bins hit = {RESULT_HIT};
      bins closed = {RESULT_CLOSED};
      bins error = {RESULT_ERROR};
      bins wait_fill = {RESULT_WAIT};
    }
  endgroup

  cg_list_lookup u_list_lookup = new;

  covergroup cg_list_hit @(posedge clk iff (rst_n && lookup_valid && lookup_ok));
    cp_bank: coverpoint lookup_bank {bins bank[] = {[0 : 2]};}
  endgroup

  cg_list_hit u_list_hit = new;

  c_lookup_blocked: cover property (@(posedge clk) disable iff (!rst_n)
    lookup_valid && lookup_hit != '0 && lookup_blocked);

  // List reads as issued
  c_read_chain_only: cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && issue_chain);
  c_read_lead_group: cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && !issue_chain && issue_lead);
  c_read_group_with_chain: cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && !issue_chain && issue_with_chain);
  c_read_chained_page: cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && !issue_chain && issue_chained_page);
  c_read_last_group: cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && !issue_chain && issue_last_group);

  // Releases
  c_release_ok: cover property (@(posedge clk) disable iff (!rst_n)
    release_valid && !release_error);
  c_release_error: cover property (@(posedge clk) disable iff (!rst_n)
    release_valid && release_error);

endmodule
