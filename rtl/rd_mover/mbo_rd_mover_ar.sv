// Read mover AR queue

module mbo_rd_mover_ar
  import mbo_pkg::*;
  import mbo_rd_mover_pkg::*;
#(
    parameter  int SLOTS  = RD_SLOTS,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Reads of new slots
    input  logic                          push_valid,
    output logic                          push_ready,
    input  rd_ar_entry_t                  push_entry,
    output logic         [AR_COUNT_W-1:0] count,

    // Tags whose queued reads are dropped
    input logic             stop_valid,
    input logic [TAG_W-1:0] stop_tag,
    input logic             cut_valid,
    input logic [TAG_W-1:0] cut_tag,

    // Host port reads
    output logic    rd_hport_ar_valid,
    input  logic    hport_rd_ar_ready,
    output mbo_ax_t rd_hport_ar,

    // Dropped reads
    output logic              drop_valid,
    output logic [SLOT_W-1:0] drop_slot
);

  localparam int AR_POINTER_W = $clog2(AR_DEPTH);

  rd_ar_entry_t                    entry        [AR_DEPTH];
  logic         [    AR_DEPTH-1:0] entry_kill;
  logic         [AR_POINTER_W-1:0] write_ptr;
  logic         [AR_POINTER_W-1:0] read_ptr;
  logic                            push;
  logic                            pop;
  logic                            head_valid;
  logic                            head_kill;
  logic                            head_offered;
  logic                            issue;
  logic                            push_kill;

  // Step a queue pointer
  function automatic logic [AR_POINTER_W-1:0] next_ptr(input logic [AR_POINTER_W-1:0] ptr);
    return (ptr == AR_POINTER_W'(AR_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Offer the head unless its tag was stopped or cut before it was offered
  // An offered address is never withdrawn, so a kill that comes while the head waits for
  // ready lets it go out.
  assign head_valid = count != '0;
  assign head_kill = entry_kill[read_ptr];
  assign rd_hport_ar_valid = head_valid && (head_offered || !head_kill);
  assign rd_hport_ar = entry[read_ptr].ar;
  assign issue = rd_hport_ar_valid && hport_rd_ar_ready;
  assign drop_valid = head_valid && !head_offered && head_kill;
  assign drop_slot = entry[read_ptr].slot[SLOT_W-1:0];

  assign push_ready = count != AR_COUNT_W'(AR_DEPTH);
  assign push = push_valid && push_ready;
  assign pop = issue || drop_valid;

  // Kill a new read whose stop arrives while it is queued
  // A cut needs no such check, because each walker answer is either a new read or a cut.
  assign push_kill = stop_valid && stop_tag == push_entry.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      count        <= '0;
      head_offered <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      if (push != pop) begin
        count <= push ? count + 1'b1 : count - 1'b1;
      end
      head_offered <= rd_hport_ar_valid && !hport_rd_ar_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_ptr] <= push_entry;
    end
  end

  // Mark queued reads of stopped and cut tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_kill <= '0;
    end else begin
      for (int i = 0; i < AR_DEPTH; i++) begin
        if (push && write_ptr == AR_POINTER_W'(i)) begin
          entry_kill[i] <= push_kill;
        end else if ((stop_valid && stop_tag == entry[i].tag) ||
                     (cut_valid && cut_tag == entry[i].tag)) begin
          entry_kill[i] <= 1'b1;
        end
      end
    end
  end

endmodule
