// SQ entries ahead of the parser check

module mbo_qctx_sq_flight
  import mbo_pkg::*;
#(
    parameter  int NUM_QUEUES = 129,
    localparam int INDEX_W    = $clog2(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    // Entries claimed
    input logic               claim_valid,
    input logic [INDEX_W-1:0] claim_index,
    input logic [CLAIM_W-1:0] claim_count,

    // Queues created
    input logic               create_valid,
    input logic [INDEX_W-1:0] create_index,

    // Entries past the parser check
    input logic               checked_valid,
    input logic [INDEX_W-1:0] checked_index,

    // Queues with no entry of their present life left before the check
    output logic [NUM_QUEUES-1:0] idle
);

  // Twice the fetch buffer, which covers the entries that have left it and not yet been checked
  localparam int COUNT_W = $clog2(2 * FETCH_SLOTS * FETCH_MAX_ENTRIES);

  logic                               checked_valid_q;
  logic [   INDEX_W-1:0]              checked_index_q;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] count;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] stale;

  // Register the parser pulse
  // It comes from another unit, so the count decode starts from a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_valid_q <= 1'b0;
    end else begin
      checked_valid_q <= checked_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (checked_valid) begin
      checked_index_q <= checked_index;
    end
  end

  // Count per queue
  // A disable deletes its queues without waiting for their entries, so a queue created again can
  // still have entries of its last life ahead of the parser. A create marks every entry counted
  // as stale, and because one queue's entries are checked in claim order, each check retires a
  // stale entry first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      stale <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic claimed;
        logic checked;
        logic created;
        claimed = claim_valid && (claim_index == INDEX_W'(q));
        checked = checked_valid_q && (checked_index_q == INDEX_W'(q));
        created = create_valid && (create_index == INDEX_W'(q));
        if (claimed || checked) begin
          count[q] <= count[q] + (claimed ? COUNT_W'(claim_count) : '0) - COUNT_W'(checked);
        end

        // Mark every entry still counted as stale at a create
        if (created) begin
          stale[q] <= count[q] - COUNT_W'(checked);
        end else if (checked && stale[q] != '0) begin
          stale[q] <= stale[q] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      idle[q] = count[q] == stale[q];
    end
  end

endmodule
