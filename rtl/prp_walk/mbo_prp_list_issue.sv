// PRP list read issue

module mbo_prp_list_issue
  import mbo_pkg::*;
  import mbo_prp_walk_pkg::*;
#(
    parameter  int NUM_SLOTS    = LIST_SLOTS,
    localparam int SLOT_INDEX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Slots asking for a read
    input  logic           [   NUM_SLOTS-1:0] fetch_request,
    output logic           [SLOT_INDEX_W-1:0] grant_slot,
    input  mbo_list_slot_t                    grant_state,

    // Free read ID
    input logic [LIST_ID_W-1:0] id_pick,
    input logic                 id_available,

    // Issued read
    output logic            busy,
    output mbo_list_issue_t issue,
    output mbo_list_read_t  issue_read,

    // Host port list reads
    output logic    ar_valid,
    input  logic    ar_ready,
    output mbo_ax_t ar
);

  localparam int ENTRY_W = WALK_ENTRY_W;
  localparam int QADDR_W = LIST_QADDR_W;
  localparam int PAGE_SLOT_W = LIST_PAGE_SLOT_W;
  localparam int GROUP_SLOTS = LIST_GROUP_SLOTS;
  localparam int GROUP_W = LIST_GROUP_W;
  localparam int LANE_W = LIST_LANE_W;
  localparam int BEAT_W = LIST_BEAT_W;

  // verilator lint_off UNUSEDSIGNAL
  // The issue arbiter is read by index.
  logic           [   NUM_SLOTS-1:0] issue_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic           [SLOT_INDEX_W-1:0] issue_grant_index;
  logic                              issue_grant_valid;
  logic                              issue_start;
  logic                              issue_valid_s1;
  logic           [SLOT_INDEX_W-1:0] issue_slot_s1;

  logic                              issue_valid_s2;
  logic           [SLOT_INDEX_W-1:0] issue_slot_s2;
  mbo_list_slot_t                    issue_state_s2;
  logic           [ PAGE_SLOT_W-1:0] page_slot_mask_s2;
  logic           [ PAGE_SLOT_W-1:0] page_position_s2;
  logic           [ PAGE_SLOT_W-1:0] slots_after_s2;
  logic           [     GROUP_W-1:0] group_start_s2;
  logic           [       GROUP_W:0] group_slots_s2;
  logic                              last_group_s2;
  logic                              chained_page_s2;
  logic                              with_chain_s2;
  logic           [       GROUP_W:0] data_slots_s2;
  logic           [     QADDR_W-1:0] next_addr_s2;
  logic           [     QADDR_W-1:0] chain_read_addr_s2;

  // verilator lint_off UNUSEDSIGNAL
  // Only the fetch fields of the snapshot are used here.
  mbo_list_slot_t                    issue_state_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic                              issue_valid_s3;
  logic           [SLOT_INDEX_W-1:0] issue_slot_s3;
  // verilator lint_off UNUSEDSIGNAL
  // A chained page has fewer slots left than entries remain, so the high bits are zero.
  logic           [ PAGE_SLOT_W-1:0] slots_after_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic           [     GROUP_W-1:0] group_start_s3;
  logic           [       GROUP_W:0] group_slots_s3;
  logic                              last_group_s3;
  logic                              chained_page_s3;
  logic                              with_chain_s3;
  logic           [       GROUP_W:0] data_slots_s3;
  logic           [       GROUP_W:0] read_slots_s3;
  // verilator lint_off UNUSEDSIGNAL
  // Only the beat of the last slot sets the length.
  logic           [     GROUP_W-1:0] last_slot_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic           [     QADDR_W-1:0] next_addr_s3;
  logic           [     QADDR_W-1:0] chain_read_addr_s3;
  mbo_ax_t                           ar_s3;

  // Issue one read at a time
  // A read passes three stages before it reaches the port, and no other read starts meanwhile,
  // so the slot state seen by the issue stages cannot change under them.
  assign busy        = issue_valid_s1 || issue_valid_s2 || issue_valid_s3;
  assign issue_start = issue_grant_valid && id_available && !busy && !ar_valid;

  mbo_rr_arb #(
      .N(NUM_SLOTS)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fetch_request),
      .advance    (issue_start),
      .grant      (issue_grant),
      .grant_index(issue_grant_index),
      .grant_valid(issue_grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1 <= 1'b0;
      issue_slot_s1  <= '0;
    end else begin
      issue_valid_s1 <= issue_start;
      if (issue_start) begin
        issue_slot_s1 <= issue_grant_index;
      end
    end
  end

  assign grant_slot = issue_slot_s1;

  // Snapshot the granted slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s2 <= 1'b0;
      issue_slot_s2  <= '0;
      issue_state_s2 <= '0;
    end else begin
      issue_valid_s2 <= issue_valid_s1;
      if (issue_valid_s1) begin
        issue_slot_s2  <= issue_slot_s1;
        issue_state_s2 <= grant_state;
      end
    end
  end

  // Shape the group or chain read
  // A group ends at the next 512-byte boundary, which never lies past the page end. The chain
  // slot is the last slot of the page, so only the page's last group can carry it. The page is
  // chained when more entries remain than the slots left in it.
  assign page_slot_mask_s2 = list_page_slot_mask(issue_state_s2.shift);
  assign page_position_s2 = PAGE_SLOT_W'(issue_state_s2.fetch_addr) & page_slot_mask_s2;
  assign slots_after_s2 = ~page_position_s2 & page_slot_mask_s2;
  assign group_start_s2 = issue_state_s2.fetch_addr[GROUP_W-1:0];
  assign group_slots_s2 = (GROUP_W + 1)'(GROUP_SLOTS) - (GROUP_W + 1)'(group_start_s2);
  assign last_group_s2 = (page_position_s2 | PAGE_SLOT_W'(GROUP_SLOTS - 1)) == page_slot_mask_s2;
  assign chained_page_s2 = PAGE_SLOT_W'(issue_state_s2.fetch_left - 1'b1) > slots_after_s2;
  assign with_chain_s2 = last_group_s2 && chained_page_s2;

  always_comb begin
    if (with_chain_s2) begin
      data_slots_s2 = group_slots_s2 - 1'b1;
    end else if (ENTRY_W'(group_slots_s2) < issue_state_s2.fetch_left) begin
      data_slots_s2 = group_slots_s2;
    end else begin
      data_slots_s2 = (GROUP_W + 1)'(issue_state_s2.fetch_left);
    end
  end

  // Step to the next group inside the page
  // Only the slot bits inside the page change, so the step needs no full-width add.
  always_comb begin
    logic [PAGE_SLOT_W-1:0] stepped;
    stepped = (PAGE_SLOT_W'(issue_state_s2.fetch_addr) | PAGE_SLOT_W'(GROUP_SLOTS - 1)) + 1'b1;
    next_addr_s2 = (issue_state_s2.fetch_addr & ~QADDR_W'(page_slot_mask_s2)) |
        QADDR_W'(stepped & page_slot_mask_s2);
  end

  assign chain_read_addr_s2 = issue_state_s2.fetch_addr | QADDR_W'(page_slot_mask_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s3 <= 1'b0;
      issue_slot_s3  <= '0;
      issue_state_s3 <= '0;
    end else begin
      issue_valid_s3 <= issue_valid_s2;
      if (issue_valid_s2) begin
        issue_slot_s3  <= issue_slot_s2;
        issue_state_s3 <= issue_state_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s2) begin
      slots_after_s3     <= slots_after_s2;
      group_start_s3     <= group_start_s2;
      group_slots_s3     <= group_slots_s2;
      last_group_s3      <= last_group_s2;
      chained_page_s3    <= chained_page_s2;
      with_chain_s3      <= with_chain_s2;
      data_slots_s3      <= data_slots_s2;
      next_addr_s3       <= next_addr_s2;
      chain_read_addr_s3 <= chain_read_addr_s2;
    end
  end

  // Build the read and its context
  // The first group gates the release unless it carries the chain pointer. Then the release
  // waits for the next group too, because a first group at the end of a list page can be short.
  assign read_slots_s3 = with_chain_s3 ? group_slots_s3 : data_slots_s3;
  assign last_slot_s3  = group_start_s3 + GROUP_W'(read_slots_s3 - 1'b1);

  always_comb begin
    issue = '0;
    issue.valid = issue_valid_s3;
    issue.slot = LIST_SLOT_W'(issue_slot_s3);
    issue.chain = issue_state_s3.chain_need;
    issue.lead            = !issue_state_s3.chain_need && !issue_state_s3.led &&
        !(with_chain_s3 && !issue_state_s3.started);
    issue.last_group = last_group_s3;
    issue.chained_page = chained_page_s3;
    issue.with_chain = with_chain_s3;
    issue.group_start = group_start_s3;
    issue.data_slots = data_slots_s3;
    issue.next_addr = next_addr_s3;
    issue.chain_read_addr = chain_read_addr_s3;
    issue.chain_entry = issue_state_s3.fetch_entry + ENTRY_W'(slots_after_s3);
  end

  always_comb begin
    ar_s3            = '0;
    ar_s3.id         = HID_W'(ID_WALK_BASE) | HID_W'(id_pick);
    ar_s3.fn         = issue_state_s3.fn;
    issue_read       = '0;
    issue_read.valid = 1'b1;
    issue_read.slot  = LIST_SLOT_W'(issue_slot_s3);
    issue_read.gen   = issue_state_s3.gen;
    issue_read.shift = issue_state_s3.shift;
    if (issue_state_s3.chain_need) begin
      ar_s3.addr       = {issue_state_s3.chain_addr[QADDR_W-1:LANE_W], 5'b0};
      ar_s3.len        = '0;
      issue_read.chain = 1'b1;
      issue_read.low   = issue_state_s3.chain_entry;
      issue_read.start = GROUP_W'(GROUP_SLOTS - 1);
      issue_read.beat  = BEAT_W'((GROUP_SLOTS - 1) >> LANE_W);
    end else begin
      ar_s3.addr = {issue_state_s3.fetch_addr[QADDR_W-1:LANE_W], 5'b0};
      ar_s3.len = HLEN_W'(last_slot_s3[GROUP_W-1:LANE_W] - group_start_s3[GROUP_W-1:LANE_W]);
      issue_read.carries_chain = with_chain_s3 && !issue_state_s3.chain_separate;
      issue_read.first = !issue_state_s3.started;
      issue_read.lead = issue.lead;
      issue_read.bank = issue_state_s3.next_bank;
      issue_read.start = group_start_s3;
      issue_read.count = data_slots_s3;
      issue_read.low = issue_state_s3.fetch_entry;
      issue_read.beat = group_start_s3[GROUP_W-1:LANE_W];
    end
  end

  // Hold the read request for the host port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar       <= '0;
    end else if (issue_valid_s3) begin
      ar_valid <= 1'b1;
      ar       <= ar_s3;
    end else if (ar_ready) begin
      ar_valid <= 1'b0;
    end
  end

endmodule
