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

  // Twice the fetch slots of one class, because one queue holds slots of its own class only, and
  // the other half covers the entries that have left the buffer and not yet been checked
  localparam int COUNT_W = $clog2(2 * FETCH_IO_SLOTS * FETCH_MAX_ENTRIES);

  logic                               checked_valid_q;
  logic [   INDEX_W-1:0]              checked_index_q;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] count;
  logic [NUM_QUEUES-1:0]              claimed_since_create;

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic claimed;
        logic checked;
        claimed = claim_valid && (claim_index == INDEX_W'(q));
        checked = checked_valid_q && (checked_index_q == INDEX_W'(q));
        if (claimed || checked) begin
          count[q] <= count[q] + (claimed ? COUNT_W'(claim_count) : '0) - COUNT_W'(checked);
        end
      end
    end
  end

  // Note the queues that have claimed entries since their create
  // A disable deletes its queues without waiting for their entries, so a queue created again can
  // still count entries of its last life. A queue that has claimed nothing since is idle at once.
  // Once it has claimed, its entries are checked after the older ones because one queue's entries
  // reach the parser in claim order, so it is idle when the whole count is zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_since_create <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic claimed;
        logic created;
        claimed = claim_valid && (claim_index == INDEX_W'(q)) && (claim_count != '0);
        created = create_valid && (create_index == INDEX_W'(q));
        if (claimed || created) begin
          claimed_since_create[q] <= claimed;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      idle[q] = (count[q] == '0) || !claimed_since_create[q];
    end
  end

endmodule
