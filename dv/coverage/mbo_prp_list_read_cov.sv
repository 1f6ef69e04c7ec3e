// List read beat cover points

module mbo_prp_list_read_cov
  import mbo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       beat_valid_s1,
    input logic       beat_live_s1,
    input logic       read_chain_s1,
    input logic       read_carries_chain_s1,
    input logic       read_first_s1,
    input logic [1:0] read_bank_s1,
    input logic       read_error_s1,
    input logic       bad_entry_s1,
    input logic       chain_bad_s1
);

  logic refill;

  assign refill = beat_valid_s1 && beat_live_s1 && !read_chain_s1 && !read_first_s1;

  // Bank fills after the first group
  covergroup cg_list_refill @(posedge clk iff (rst_n && refill));
    cp_bank: coverpoint read_bank_s1 {bins bank[] = {[0 : 2]};}
  endgroup

  cg_list_refill u_list_refill = new;

  // Late beats of killed slots or older generations
  c_generation_drop: cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && !beat_live_s1);
  c_generation_drop_chain: cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && !beat_live_s1 && read_chain_s1);

  // Chain slots and entry checks
  c_chain_in_group: cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && beat_live_s1 && !read_chain_s1 && read_carries_chain_s1);
  c_chain_alone: cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && beat_live_s1 && read_chain_s1);
  c_read_error_group: cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && beat_live_s1 && read_error_s1 && !read_chain_s1);
  c_read_error_chain: cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && beat_live_s1 && read_error_s1 && read_chain_s1);
  c_bad_entry: cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && beat_live_s1 && bad_entry_s1);
  c_bad_chain: cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && beat_live_s1 && chain_bad_s1 && read_chain_s1);

endmodule
