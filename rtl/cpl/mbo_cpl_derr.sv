// Completion engine data error flags

module mbo_cpl_derr
  import mbo_pkg::*;
#(
    parameter int NUM_TAGS = num_tags_of(PF_FUNCS)
) (
    input logic clk,
    input logic rst_n,

    // Data error reports
    input  logic          walk_cpl_derr_valid,
    output logic          cpl_walk_derr_ready,
    input  mbo_data_err_t walk_cpl_derr,
    input  logic          rd_cpl_derr_valid,
    output logic          cpl_rd_derr_ready,
    input  mbo_data_err_t rd_cpl_derr,
    input  logic          wr_cpl_derr_valid,
    output logic          cpl_wr_derr_ready,
    input  mbo_data_err_t wr_cpl_derr,

    // Tag free
    input logic             retire_derr_free_valid,
    input logic [TAG_W-1:0] retire_derr_free_tag,

    // Flags of a tag, answered from a register in the next cycle
    input  logic [TAG_W-1:0] cq_derr_query_tag,
    output logic             derr_cq_query_list,
    output logic             derr_cq_query_transfer
);

  localparam int TAGS = NUM_TAGS;
  localparam int TAG_INDEX_W = $clog2(TAGS);
  localparam int DERR_PORTS = 3;
  localparam int LOW_W = 5;
  localparam int LOW_TAGS = 1 << LOW_W;
  localparam int HIGH_W = TAG_W - LOW_W;
  localparam int HIGH_TAGS = (TAGS + LOW_TAGS - 1) / LOW_TAGS;

  logic          [DERR_PORTS-1:0] derr_in_valid;
  mbo_data_err_t [DERR_PORTS-1:0] derr_in;
  logic          [DERR_PORTS-1:0] derr_valid_s1;
  mbo_data_err_t [DERR_PORTS-1:0] derr_s1;
  logic                           free_valid_s1;
  logic          [     TAG_W-1:0] free_tag_s1;
  logic          [ HIGH_TAGS-1:0] list_high_s1    [DERR_PORTS];
  logic          [ HIGH_TAGS-1:0] transfer_high_s1[DERR_PORTS];
  logic          [  LOW_TAGS-1:0] set_low_s1      [DERR_PORTS];
  logic          [ HIGH_TAGS-1:0] free_high_s1;
  logic          [  LOW_TAGS-1:0] free_low_s1;
  logic          [      TAGS-1:0] derr_list;
  logic          [      TAGS-1:0] derr_transfer;
  logic                           query_list;
  logic                           query_transfer;

  assign cpl_walk_derr_ready = 1'b1;
  assign cpl_rd_derr_ready   = 1'b1;
  assign cpl_wr_derr_ready   = 1'b1;

  assign derr_in_valid       = {wr_cpl_derr_valid, rd_cpl_derr_valid, walk_cpl_derr_valid};
  assign derr_in             = {wr_cpl_derr, rd_cpl_derr, walk_cpl_derr};

  // Register the reports and the free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_valid_s1 <= '0;
      derr_s1       <= '0;
      free_valid_s1 <= 1'b0;
      free_tag_s1   <= '0;
    end else begin
      derr_valid_s1 <= derr_in_valid;
      for (int p = 0; p < DERR_PORTS; p++) begin
        if (derr_in_valid[p]) begin
          derr_s1[p] <= derr_in[p];
        end
      end
      free_valid_s1 <= retire_derr_free_valid;
      if (retire_derr_free_valid) begin
        free_tag_s1 <= retire_derr_free_tag;
      end
    end
  end

  // Decode each registered tag into a row and a column
  always_comb begin
    for (int p = 0; p < DERR_PORTS; p++) begin
      set_low_s1[p] = LOW_TAGS'(1) << derr_s1[p].tag[LOW_W-1:0];
      for (int h = 0; h < HIGH_TAGS; h++) begin
        list_high_s1[p][h] = derr_valid_s1[p] && derr_s1[p].kind == DERR_LIST &&
            derr_s1[p].tag[TAG_W-1:LOW_W] == HIGH_W'(h);
        transfer_high_s1[p][h] = derr_valid_s1[p] && derr_s1[p].kind == DERR_TRANSFER &&
            derr_s1[p].tag[TAG_W-1:LOW_W] == HIGH_W'(h);
      end
    end
    free_low_s1 = LOW_TAGS'(1) << free_tag_s1[LOW_W-1:0];
    for (int h = 0; h < HIGH_TAGS; h++) begin
      free_high_s1[h] = free_valid_s1 && free_tag_s1[TAG_W-1:LOW_W] == HIGH_W'(h);
    end
  end

  // Set from any reporter, clear when the tag goes back to its pool
  // A clear in the same cycle as a set of one tag wins, as the tag is already free.
  for (genvar h = 0; h < HIGH_TAGS; h++) begin : g_row
    for (genvar l = 0; l < LOW_TAGS; l++) begin : g_column
      if (h * LOW_TAGS + l < TAGS) begin : g_flag
        logic list_set;
        logic transfer_set;
        logic clear;

        always_comb begin
          list_set     = 1'b0;
          transfer_set = 1'b0;
          for (int p = 0; p < DERR_PORTS; p++) begin
            list_set     = list_set || (list_high_s1[p][h] && set_low_s1[p][l]);
            transfer_set = transfer_set || (transfer_high_s1[p][h] && set_low_s1[p][l]);
          end
        end

        assign clear = free_high_s1[h] && free_low_s1[l];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            derr_list[h*LOW_TAGS+l]     <= 1'b0;
            derr_transfer[h*LOW_TAGS+l] <= 1'b0;
          end else begin
            if (clear || list_set) begin
              derr_list[h*LOW_TAGS+l] <= !clear;
            end
            if (clear || transfer_set) begin
              derr_transfer[h*LOW_TAGS+l] <= !clear;
            end
          end
        end
      end
    end
  end

  // Answer a query from the flags and the registered updates
  // The bypass lets a report seen up to the cycle before the query reach the CQE.
  always_comb begin
    query_list     = derr_list[cq_derr_query_tag[TAG_INDEX_W-1:0]];
    query_transfer = derr_transfer[cq_derr_query_tag[TAG_INDEX_W-1:0]];
    for (int p = 0; p < DERR_PORTS; p++) begin
      if (derr_valid_s1[p] && derr_s1[p].tag == cq_derr_query_tag) begin
        if (derr_s1[p].kind == DERR_LIST) begin
          query_list = 1'b1;
        end
        if (derr_s1[p].kind == DERR_TRANSFER) begin
          query_transfer = 1'b1;
        end
      end
    end
    if (free_valid_s1 && free_tag_s1 == cq_derr_query_tag) begin
      query_list     = 1'b0;
      query_transfer = 1'b0;
    end
  end

  // Register the answer
  // The row select over every tag is too deep to share its cycle with an output budget, so the
  // answer leaves the piece from a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_cq_query_list     <= 1'b0;
      derr_cq_query_transfer <= 1'b0;
    end else begin
      derr_cq_query_list     <= query_list;
      derr_cq_query_transfer <= query_transfer;
    end
  end

endmodule
