// PRP list slots and list cache

module mbo_prp_list
  import mbo_pkg::*;
#(
    parameter int ENTRY_W = 10,
    parameter int GEN_W   = 4,
    parameter int SHIFT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Registration of a list command
    input logic                   reg_valid,
    input logic [LIST_SLOT_W-1:0] reg_slot,
    input logic [      TAG_W-1:0] reg_tag,
    input logic [       FN_W-1:0] reg_fn,
    input logic [    SHIFT_W-1:0] reg_shift,
    // verilator lint_off UNUSEDSIGNAL
    // The parser has checked that PRP2 is qword aligned.
    input logic [    HADDR_W-1:0] reg_prp2,
    // verilator lint_on UNUSEDSIGNAL
    input logic [    ENTRY_W-1:0] reg_entries,

    // Close from the completion engine
    input  logic             close_valid,
    output logic             close_ready,
    input  logic [TAG_W-1:0] close_tag,

    // Stop of a tag at its claim
    input logic             stop_valid,
    input logic [TAG_W-1:0] stop_tag,

    // Function state
    input  logic [MAX_FUNCS-1:0] fn_disabling,
    output logic [MAX_FUNCS-1:0] fn_busy,

    // Generation of every slot for the chunk pipeline
    output logic [LIST_SLOTS-1:0][GEN_W-1:0] slot_gen,

    // Entry lookup
    input  logic [LIST_SLOT_W-1:0] lookup_next_slot,
    input  logic                   lookup_valid,
    input  logic [LIST_SLOT_W-1:0] lookup_slot,
    input  logic [      GEN_W-1:0] lookup_gen,
    input  logic [    ENTRY_W-1:0] lookup_entry,
    output logic                   lookup_go,
    output logic [            1:0] lookup_status,
    output logic [            1:0] lookup_lane,
    output logic [    HDATA_W-1:0] lookup_rdata,

    // Release and free
    output logic                   release_valid,
    output logic [LIST_SLOT_W-1:0] release_slot,
    output logic                   release_error,
    output logic [            7:0] release_code,
    output logic                   free_valid,
    output logic [LIST_SLOT_W-1:0] free_slot,

    // Error reports
    output logic          derr_valid,
    input  logic          derr_ready,
    output mbo_data_err_t derr,
    output logic          err_valid,
    input  logic          err_ready,
    output mbo_err_rec_t  err_record,

    // Host port list reads
    output logic    ar_valid,
    input  logic    ar_ready,
    output mbo_ax_t ar,
    input  logic    r_valid,
    input  mbo_r_t  r
);

  localparam int QADDR_W = HADDR_W - 3;
  localparam int PAGE_SLOT_W = 9 + MPS_MAX;
  localparam int GROUP_SLOTS = CHUNK_BYTES / 8;
  localparam int GROUP_W = $clog2(GROUP_SLOTS);
  localparam int BEAT_SLOTS = HBEAT_BYTES / 8;
  localparam int LANE_W = $clog2(BEAT_SLOTS);
  localparam int BEAT_W = GROUP_W - LANE_W;
  localparam int ID_W = $clog2(ID_WALK_NUM);
  localparam int CACHE_DEPTH = LIST_SLOTS * 2 * (GROUP_SLOTS / BEAT_SLOTS);
  localparam int CACHE_ADDR_W = $clog2(CACHE_DEPTH);
  localparam int SLOT_COUNT_W = 2;

  // State of one list slot
  typedef struct packed {
    logic                    active;
    logic                    started;
    logic                    released;
    logic                    killed;
    logic                    closed;
    logic                    first_done;
    logic                    first_failed;
    logic                    error;
    logic                    entry_error;
    logic                    reported;
    logic                    page_new;
    logic                    chain_wait;
    logic                    chain_need;
    logic                    chain_separate;
    logic                    chain_valid;
    logic                    next_bank;
    logic [1:0]              bank_used;
    logic [1:0]              bank_valid;
    logic [GEN_W-1:0]        gen;
    logic [TAG_W-1:0]        tag;
    logic [FN_W-1:0]         fn;
    logic [SHIFT_W-1:0]      shift;
    logic [QADDR_W-1:0]      fetch_addr;
    logic [ENTRY_W-1:0]      fetch_left;
    logic [ENTRY_W-1:0]      fetch_entry;
    logic [QADDR_W-1:0]      chain_addr;
    logic [ENTRY_W-1:0]      chain_entry;
    logic [1:0][ENTRY_W-1:0] bank_low;
    logic [1:0][ENTRY_W-1:0] bank_high;
    logic [1:0][GROUP_W-1:0] bank_offset;
    logic [ENTRY_W-1:0]      error_entry;
    logic [ENTRY_W-1:0]      consumed;
    logic [SLOT_COUNT_W-1:0] reads;
  } list_slot_t;

  // Context of one list read in flight
  typedef struct packed {
    logic                   valid;
    logic                   chain;
    logic                   carries_chain;
    logic                   first;
    logic                   bank;
    logic [LIST_SLOT_W-1:0] slot;
    logic [GEN_W-1:0]       gen;
    logic [SHIFT_W-1:0]     shift;
    logic [GROUP_W-1:0]     start;
    logic [GROUP_W:0]       count;
    logic [ENTRY_W-1:0]     low;
    logic [BEAT_W-1:0]      beat;
  } list_read_t;

  // Result of one beat, applied to its slot a cycle later
  typedef struct packed {
    logic                   valid;
    logic                   live;
    logic [LIST_SLOT_W-1:0] slot;
    logic                   last;
    logic                   first;
    logic                   bank;
    logic                   chain;
    logic                   read_error;
    logic [ENTRY_W-1:0]     read_error_entry;
    logic                   bad_entry;
    logic [ENTRY_W-1:0]     bad_entry_index;
    logic                   chain_found;
    logic                   chain_bad;
    logic [QADDR_W-1:0]     chain_addr;
    logic [ENTRY_W-1:0]     chain_entry;
  } list_beat_t;

  list_slot_t                         slots              [ LIST_SLOTS];
  list_read_t                         reads              [ID_WALK_NUM];

  logic       [  LIST_SLOTS-1:0]      fetch_request;
  // verilator lint_off UNUSEDSIGNAL
  // The issue arbiter is read by index.
  logic       [  LIST_SLOTS-1:0]      issue_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic       [ LIST_SLOT_W-1:0]      issue_grant_index;
  logic                               issue_grant_valid;
  logic                               issue_start;
  logic                               issue_valid_s1;
  logic       [ LIST_SLOT_W-1:0]      issue_slot_s1;
  logic       [ ID_WALK_NUM-1:0]      id_free;
  logic       [        ID_W-1:0]      id_pick;
  logic                               id_available;

  logic                               issue_valid_s2;
  logic       [ LIST_SLOT_W-1:0]      issue_slot_s2;
  list_slot_t                         issue_state_s2;
  logic       [ PAGE_SLOT_W-1:0]      page_slot_mask_s2;
  logic       [ PAGE_SLOT_W-1:0]      page_position_s2;
  logic       [ PAGE_SLOT_W-1:0]      slots_after_s2;
  logic       [     GROUP_W-1:0]      group_start_s2;
  logic       [       GROUP_W:0]      group_slots_s2;
  logic                               last_group_s2;
  logic                               chained_page_s2;
  logic                               with_chain_s2;
  logic       [       GROUP_W:0]      data_slots_s2;
  logic       [     QADDR_W-1:0]      next_addr_s2;
  logic       [     QADDR_W-1:0]      chain_read_addr_s2;

  // verilator lint_off UNUSEDSIGNAL
  // The apply stage reads the fetch fields of the slot only.
  list_slot_t                         issue_state_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic                               issue_valid_s3;
  logic       [ LIST_SLOT_W-1:0]      issue_slot_s3;
  logic                               issue_chain_s3;
  // verilator lint_off UNUSEDSIGNAL
  // A chained page has fewer slots left than entries remain, so the high bits are zero.
  logic       [ PAGE_SLOT_W-1:0]      slots_after_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic       [     GROUP_W-1:0]      group_start_s3;
  logic       [       GROUP_W:0]      group_slots_s3;
  logic                               last_group_s3;
  logic                               chained_page_s3;
  logic                               with_chain_s3;
  logic       [       GROUP_W:0]      data_slots_s3;
  logic       [       GROUP_W:0]      read_slots_s3;
  // verilator lint_off UNUSEDSIGNAL
  // Only the beat of the last slot sets the length.
  logic       [     GROUP_W-1:0]      last_slot_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic       [     QADDR_W-1:0]      next_addr_s3;
  logic       [     QADDR_W-1:0]      chain_read_addr_s3;
  logic       [     ENTRY_W-1:0]      chain_entry_s3;
  logic                               issue_busy;
  mbo_ax_t                            ar_s3;
  list_read_t                         read_s3;

  logic                               beat_valid_s1;
  mbo_r_t                             beat_s1;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit of a read in flight is implied by its beat.
  list_read_t                         beat_read_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic                               beat_live_s1;
  logic       [     GROUP_W-1:0]      beat_base_s1;
  list_beat_t                         beat_result_s1;
  list_beat_t                         beat_s2;
  logic                               fill_write;
  logic       [CACHE_ADDR_W-1:0]      fill_addr;

  logic       [  LIST_SLOTS-1:0]      close_hit_s1;
  logic                               close_valid_s1;
  logic       [       TAG_W-1:0]      close_tag_s1;
  logic                               close_busy;
  logic                               close_busy_s1;
  logic                               close_held_s1;
  logic       [  LIST_SLOTS-1:0]      stop_hit_s1;
  logic                               stop_valid_s1;
  logic       [       TAG_W-1:0]      stop_tag_s1;

  logic       [  LIST_SLOTS-1:0]      release_request;
  logic       [  LIST_SLOTS-1:0]      release_grant;
  logic       [ LIST_SLOT_W-1:0]      release_index;
  logic                               release_any;
  logic       [  LIST_SLOTS-1:0]      free_request;
  logic       [  LIST_SLOTS-1:0]      free_grant;
  logic       [ LIST_SLOT_W-1:0]      free_index;
  logic                               free_any;
  logic       [  LIST_SLOTS-1:0]      report_request;
  logic       [  LIST_SLOTS-1:0]      report_grant;
  logic       [ LIST_SLOT_W-1:0]      report_index;
  logic                               report_any;
  logic                               report_start;
  logic       [  LIST_SLOTS-1:0]      kill;
  logic       [  LIST_SLOTS-1:0][1:0] bank_done;

  // verilator lint_off UNUSEDSIGNAL
  // The lookup reads the bank and error fields of the slot only.
  list_slot_t                         lookup_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                               lookup_hit0;
  logic                               lookup_hit1;
  logic                               lookup_bank;
  logic       [     GROUP_W-1:0]      lookup_position;
  logic                               lookup_read;
  logic                               lookup_ok;
  logic       [CACHE_ADDR_W-1:0]      cache_addr;

  // Derive the list page geometry
  function automatic logic [PAGE_SLOT_W-1:0] page_slot_mask(input logic [SHIFT_W-1:0] shift);
    case (shift)
      3'd0: page_slot_mask = PAGE_SLOT_W'((1 << 9) - 1);
      3'd1: page_slot_mask = PAGE_SLOT_W'((1 << 10) - 1);
      3'd2: page_slot_mask = PAGE_SLOT_W'((1 << 11) - 1);
      3'd3: page_slot_mask = PAGE_SLOT_W'((1 << 12) - 1);
      default: page_slot_mask = PAGE_SLOT_W'((1 << PAGE_SLOT_W) - 1);
    endcase
  endfunction

  function automatic logic [HADDR_W-1:0] page_byte_mask(input logic [SHIFT_W-1:0] shift);
    page_byte_mask = HADDR_W'({page_slot_mask(shift), 3'b111});
  endfunction

  // Export the generations
  for (genvar s = 0; s < LIST_SLOTS; s++) begin : g_gen
    assign slot_gen[s] = slots[s].gen;
  end

  // Kill slots of closed tags and disabling functions
  // The close compares the tag against every live slot, which is a compare of 32 registers
  // and not a search of a RAM.
  // A stop kills a released slot at the claim, so its lookups are refused and no further list
  // read starts. The slot stays allocated until the close of the tag frees it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_s1 <= 1'b0;
      close_tag_s1   <= '0;
      stop_valid_s1  <= 1'b0;
      stop_tag_s1    <= '0;
    end else begin
      close_valid_s1 <= close_valid;
      if (close_valid) begin
        close_tag_s1 <= close_tag;
      end
      stop_valid_s1 <= stop_valid;
      if (stop_valid) begin
        stop_tag_s1 <= stop_tag;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < LIST_SLOTS; s++) begin
      close_hit_s1[s] = close_valid_s1 && slots[s].active && !slots[s].closed &&
          slots[s].tag == close_tag_s1;
      stop_hit_s1[s] = stop_valid_s1 && slots[s].active && slots[s].released &&
          !slots[s].killed && slots[s].tag == stop_tag_s1;
      kill[s] = slots[s].active && !slots[s].killed && fn_disabling[slots[s].fn];
    end
  end

  // Hold a close until the slot of its tag is freed
  // The slot is killed as soon as the close is offered, and it is freed once its list reads have
  // returned, so the completion cannot be written ahead of a list read of the tag. The compare
  // with every slot is registered, so the ready is a flop. It is given only to a close that was
  // already offered in the previous cycle, which the valid-ready rule keeps unchanged.
  always_comb begin
    close_busy = 1'b0;
    for (int s = 0; s < LIST_SLOTS; s++) begin
      if (slots[s].active && slots[s].tag == close_tag) begin
        close_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_held_s1 <= 1'b0;
      close_busy_s1 <= 1'b0;
    end else begin
      close_held_s1 <= close_valid && !close_ready;
      close_busy_s1 <= close_busy;
    end
  end

  assign close_ready = close_held_s1 && !close_busy_s1;

  // Report busy functions
  always_comb begin
    fn_busy = '0;
    for (int s = 0; s < LIST_SLOTS; s++) begin
      if (slots[s].active && (slots[s].reads != '0 || !slots[s].released)) begin
        fn_busy[slots[s].fn] = 1'b1;
      end
    end
  end

  // Pick a slot that needs a list read
  // A slot registered for a function that is already disabling is killed in its first cycle,
  // so it is kept from the issue in that cycle too.
  always_comb begin
    for (int s = 0; s < LIST_SLOTS; s++) begin
      fetch_request[s] = slots[s].active && !slots[s].killed && !kill[s] &&
          (slots[s].chain_need || (slots[s].fetch_left != '0 && !slots[s].chain_wait &&
          !slots[s].bank_used[slots[s].next_bank] &&
          !(slots[s].error && slots[s].fetch_entry >= slots[s].error_entry)));
    end
  end

  always_comb begin
    id_pick      = '0;
    id_available = 1'b0;
    for (int i = ID_WALK_NUM - 1; i >= 0; i--) begin
      id_free[i] = !reads[i].valid;
      if (id_free[i]) begin
        id_pick      = ID_W'(i);
        id_available = 1'b1;
      end
    end
  end

  // Issue one read at a time
  // A read passes three stages before it reaches the port, and no other read starts meanwhile,
  // so the slot state seen by the issue stages cannot change under them.
  assign issue_busy  = issue_valid_s1 || issue_valid_s2 || issue_valid_s3;
  assign issue_start = issue_grant_valid && id_available && !issue_busy && !ar_valid;

  mbo_rr_arb #(
      .N(LIST_SLOTS)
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
        issue_state_s2 <= slots[issue_slot_s1];
      end
    end
  end

  // Shape the group or chain read
  // A group ends at the next 512-byte boundary, which never lies past the page end. The chain
  // slot is the last slot of the page, so only the page's last group can carry it. The page is
  // chained when more entries remain than the slots left in it.
  assign page_slot_mask_s2 = page_slot_mask(issue_state_s2.shift);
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
  assign issue_chain_s3 = issue_state_s3.chain_need;
  assign read_slots_s3  = with_chain_s3 ? group_slots_s3 : data_slots_s3;
  assign last_slot_s3   = group_start_s3 + GROUP_W'(read_slots_s3 - 1'b1);
  assign chain_entry_s3 = issue_state_s3.fetch_entry + ENTRY_W'(slots_after_s3);

  always_comb begin
    ar_s3         = '0;
    ar_s3.id      = HID_W'(ID_WALK_BASE) | HID_W'(id_pick);
    ar_s3.fn      = issue_state_s3.fn;
    read_s3       = '0;
    read_s3.valid = 1'b1;
    read_s3.slot  = issue_slot_s3;
    read_s3.gen   = issue_state_s3.gen;
    read_s3.shift = issue_state_s3.shift;
    if (issue_chain_s3) begin
      ar_s3.addr    = {issue_state_s3.chain_addr[QADDR_W-1:LANE_W], 5'b0};
      ar_s3.len     = '0;
      read_s3.chain = 1'b1;
      read_s3.low   = issue_state_s3.chain_entry;
      read_s3.start = GROUP_W'(GROUP_SLOTS - 1);
      read_s3.beat  = BEAT_W'((GROUP_SLOTS - 1) >> LANE_W);
    end else begin
      ar_s3.addr = {issue_state_s3.fetch_addr[QADDR_W-1:LANE_W], 5'b0};
      ar_s3.len = HLEN_W'(last_slot_s3[GROUP_W-1:LANE_W] - group_start_s3[GROUP_W-1:LANE_W]);
      read_s3.carries_chain = with_chain_s3 && !issue_state_s3.chain_separate;
      read_s3.first = !issue_state_s3.started;
      read_s3.bank = issue_state_s3.next_bank;
      read_s3.start = group_start_s3;
      read_s3.count = data_slots_s3;
      read_s3.low = issue_state_s3.fetch_entry;
      read_s3.beat = group_start_s3[GROUP_W-1:LANE_W];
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

  // Register returning beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      beat_s1 <= r;
    end
  end

  // Check the entries of a beat
  // A read of a killed slot or an older generation is dropped here, before it can touch the
  // cache or the slot.
  assign beat_read_s1 = reads[beat_s1.id[ID_W-1:0]];
  assign beat_live_s1 = slots[beat_read_s1.slot].active && !slots[beat_read_s1.slot].killed &&
      slots[beat_read_s1.slot].gen == beat_read_s1.gen;
  assign beat_base_s1 = {beat_read_s1.beat, LANE_W'(0)};

  always_comb begin
    logic [HADDR_W-1:0] entry;
    logic [  GROUP_W:0] position;
    beat_result_s1                  = '0;
    beat_result_s1.valid            = beat_valid_s1;
    beat_result_s1.live             = beat_live_s1;
    beat_result_s1.slot             = beat_read_s1.slot;
    beat_result_s1.last             = beat_s1.last;
    beat_result_s1.first            = beat_read_s1.first;
    beat_result_s1.bank             = beat_read_s1.bank;
    beat_result_s1.chain            = beat_read_s1.chain;
    beat_result_s1.read_error       = beat_s1.resp != RESP_OKAY;
    beat_result_s1.read_error_entry = beat_read_s1.low;
    beat_result_s1.bad_entry_index  = '1;
    for (int lane = BEAT_SLOTS - 1; lane >= 0; lane--) begin
      entry    = beat_s1.data[lane*64+:64];
      position = (GROUP_W + 1)'(beat_base_s1) + (GROUP_W + 1)'(lane);
      if (!beat_read_s1.chain && position >= (GROUP_W + 1)'(beat_read_s1.start) &&
          position < (GROUP_W + 1)'(beat_read_s1.start) + beat_read_s1.count &&
          (entry & page_byte_mask(
              beat_read_s1.shift
          )) != '0) begin
        beat_result_s1.bad_entry = 1'b1;
        beat_result_s1.bad_entry_index = beat_read_s1.low +
            ENTRY_W'(position - (GROUP_W + 1)'(beat_read_s1.start));
      end
    end
    if (beat_read_s1.chain || (beat_read_s1.carries_chain &&
                               beat_read_s1.beat == BEAT_W'((GROUP_SLOTS - 1) >> LANE_W))) begin
      entry = beat_s1.data[HDATA_W-64+:64];
      beat_result_s1.chain_found = !beat_result_s1.read_error;
      beat_result_s1.chain_bad = entry[2:0] != '0;
      beat_result_s1.chain_addr = entry[HADDR_W-1:3];
      beat_result_s1.chain_entry  = beat_read_s1.chain ? beat_read_s1.low :
          beat_read_s1.low + ENTRY_W'(beat_read_s1.count);
      if (beat_read_s1.chain) begin
        beat_result_s1.read_error_entry = beat_read_s1.low;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s2 <= '0;
    end else begin
      beat_s2 <= beat_result_s1;
    end
  end

  // Track the reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ID_WALK_NUM; i++) begin
        reads[i] <= '0;
      end
    end else begin
      if (beat_valid_s1) begin
        reads[beat_s1.id[ID_W-1:0]].beat <= beat_read_s1.beat + 1'b1;
        if (beat_s1.last) begin
          reads[beat_s1.id[ID_W-1:0]].valid <= 1'b0;
        end
      end
      if (issue_valid_s3) begin
        reads[id_pick] <= read_s3;
      end
    end
  end

  // Write beats into the cache
  // Fills take the single port first, and a lookup in the same cycle waits one cycle.
  assign fill_write = beat_valid_s1 && beat_live_s1 && !beat_read_s1.chain;
  assign fill_addr  = {beat_read_s1.slot, beat_read_s1.bank, beat_read_s1.beat};

  // Resolve the lookup at the head of the translation queue
  // The slot state is taken from a register loaded a cycle earlier. It can only be late by one
  // cycle, which delays a lookup but never serves a refilled bank, because a bank is refilled
  // only after a later lookup has moved past it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_state <= '0;
    end else begin
      lookup_state <= slots[lookup_next_slot];
    end
  end

  assign lookup_hit0 = lookup_state.bank_valid[0] && lookup_entry >= lookup_state.bank_low[0] &&
      lookup_entry < lookup_state.bank_high[0];
  assign lookup_hit1 = lookup_state.bank_valid[1] && lookup_entry >= lookup_state.bank_low[1] &&
      lookup_entry < lookup_state.bank_high[1];
  assign lookup_bank = !lookup_hit0;
  assign lookup_position = GROUP_W'(lookup_entry) + lookup_state.bank_offset[lookup_bank];

  always_comb begin
    lookup_go     = 1'b0;
    lookup_read   = 1'b0;
    lookup_ok     = 1'b0;
    lookup_status = CHUNK_OK;
    if (lookup_valid) begin
      if (!lookup_state.active || lookup_state.killed || lookup_state.gen != lookup_gen) begin
        lookup_go     = 1'b1;
        lookup_status = CHUNK_CLOSED;
      end else if (lookup_state.error && lookup_entry >= lookup_state.error_entry) begin
        lookup_go     = 1'b1;
        lookup_status = CHUNK_ERROR;
      end else if ((lookup_hit0 || lookup_hit1) && !beat_valid_s1) begin
        lookup_go   = 1'b1;
        lookup_read = 1'b1;
        lookup_ok   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_read) begin
      lookup_lane <= lookup_position[LANE_W-1:0];
    end
  end

  // Keep the list cache
  assign cache_addr = fill_write ? fill_addr :
      {lookup_slot, lookup_bank, lookup_position[GROUP_W-1:LANE_W]};

  mbo_ram_sp #(
      .DEPTH(CACHE_DEPTH),
      .WIDTH(HDATA_W)
  ) u_cache (
      .clk  (clk),
      .en   (fill_write || lookup_read),
      .we   (fill_write),
      .addr (cache_addr),
      .wdata(beat_s1.data),
      .rdata(lookup_rdata)
  );

  // Free a bank once a lookup has moved past it
  always_comb begin
    for (int s = 0; s < LIST_SLOTS; s++) begin
      for (int b = 0; b < 2; b++) begin
        bank_done[s][b] = slots[s].bank_used[b] && slots[s].bank_valid[b] &&
            slots[s].consumed >= slots[s].bank_high[b];
      end
    end
  end

  // Pick releases, frees and error reports
  always_comb begin
    for (int s = 0; s < LIST_SLOTS; s++) begin
      release_request[s] = slots[s].active && !slots[s].killed && slots[s].first_done &&
          !slots[s].released && !kill[s] && !close_hit_s1[s];
      free_request[s] = slots[s].active && slots[s].reads == '0 &&
          !issue_busy && (slots[s].closed || (slots[s].killed && !slots[s].released));
      report_request[s] = slots[s].active && !slots[s].killed && slots[s].released &&
          slots[s].error && !slots[s].reported;
    end
  end

  mbo_rr_arb #(
      .N(LIST_SLOTS)
  ) u_release_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (release_request),
      .advance    (1'b1),
      .grant      (release_grant),
      .grant_index(release_index),
      .grant_valid(release_any)
  );

  mbo_rr_arb #(
      .N(LIST_SLOTS)
  ) u_free_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (free_request),
      .advance    (1'b1),
      .grant      (free_grant),
      .grant_index(free_index),
      .grant_valid(free_any)
  );

  assign report_start = report_any && !err_valid && !derr_valid;

  mbo_rr_arb #(
      .N(LIST_SLOTS)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (report_request),
      .advance    (report_start),
      .grant      (report_grant),
      .grant_index(report_index),
      .grant_valid(report_any)
  );

  // Drive the release and free pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_slot  <= '0;
      release_error <= 1'b0;
      release_code  <= '0;
      free_valid    <= 1'b0;
      free_slot     <= '0;
    end else begin
      release_valid <= release_any;
      free_valid    <= free_any;
      if (release_any) begin
        release_slot  <= release_index;
        release_error <= slots[release_index].first_failed;
        release_code  <= slots[release_index].entry_error ? ERR_LIST_ENTRY : ERR_LIST_READ;
      end
      if (free_any) begin
        free_slot <= free_index;
      end
    end
  end

  // Drive the error record and the data error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid  <= 1'b0;
      err_record <= '0;
      derr_valid <= 1'b0;
      derr       <= '0;
    end else begin
      if (report_start) begin
        err_valid            <= 1'b1;
        err_record           <= '0;
        err_record.code      <= slots[report_index].entry_error ? ERR_LIST_ENTRY : ERR_LIST_READ;
        err_record.fn        <= slots[report_index].fn;
        err_record.tag       <= slots[report_index].tag;
        err_record.tag_valid <= 1'b1;
        derr_valid           <= 1'b1;
        derr.tag             <= slots[report_index].tag;
        derr.kind            <= slots[report_index].entry_error ? DERR_LIST : DERR_TRANSFER;
      end else begin
        if (err_ready) begin
          err_valid <= 1'b0;
        end
        if (derr_ready) begin
          derr_valid <= 1'b0;
        end
      end
    end
  end

  // Update the slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LIST_SLOTS; s++) begin
        slots[s] <= '0;
      end
    end else begin
      for (int s = 0; s < LIST_SLOTS; s++) begin
        logic up;
        logic down;
        up   = issue_valid_s3 && issue_slot_s3 == LIST_SLOT_W'(s);
        down = beat_s2.valid && beat_s2.last && beat_s2.slot == LIST_SLOT_W'(s);
        if (up && !down) begin
          slots[s].reads <= slots[s].reads + 1'b1;
        end else if (down && !up) begin
          slots[s].reads <= slots[s].reads - 1'b1;
        end

        // Apply a returned beat
        if (beat_s2.valid && beat_s2.live && beat_s2.slot == LIST_SLOT_W'(s)) begin
          logic               record;
          logic               record_entry;
          logic [ENTRY_W-1:0] record_index;
          record       = 1'b0;
          record_entry = 1'b0;
          record_index = '0;
          if (beat_s2.read_error) begin
            record       = 1'b1;
            record_index = beat_s2.read_error_entry;
          end else if (beat_s2.bad_entry) begin
            record       = 1'b1;
            record_entry = 1'b1;
            record_index = beat_s2.bad_entry_index;
          end else if (beat_s2.chain_found && beat_s2.chain_bad) begin
            record       = 1'b1;
            record_entry = 1'b1;
            record_index = beat_s2.chain_entry;
          end
          if (record && beat_s2.first) begin
            slots[s].first_failed <= 1'b1;
          end
          if (record && (!slots[s].error || record_index < slots[s].error_entry)) begin
            slots[s].error       <= 1'b1;
            slots[s].entry_error <= record_entry;
            slots[s].error_entry <= record_index;
          end
          if (beat_s2.chain_found && !beat_s2.chain_bad) begin
            slots[s].chain_valid <= 1'b1;
            slots[s].chain_addr  <= beat_s2.chain_addr;
          end
          if (beat_s2.last && !beat_s2.chain && !beat_s2.read_error) begin
            slots[s].bank_valid[beat_s2.bank] <= 1'b1;
          end
          if (beat_s2.last && beat_s2.first) begin
            slots[s].first_done <= 1'b1;
          end
        end

        // Note how far the lookups have gone
        if (lookup_ok && lookup_slot == LIST_SLOT_W'(s) && lookup_entry > slots[s].consumed) begin
          slots[s].consumed <= lookup_entry;
        end
        for (int b = 0; b < 2; b++) begin
          if (bank_done[s][b]) begin
            slots[s].bank_used[b]  <= 1'b0;
            slots[s].bank_valid[b] <= 1'b0;
          end
        end

        // Issue a group or the chain read
        if (up) begin
          if (issue_chain_s3) begin
            slots[s].chain_need <= 1'b0;
          end else begin
            slots[s].page_new <= 1'b0;
            slots[s].started <= 1'b1;
            slots[s].bank_used[slots[s].next_bank] <= 1'b1;
            slots[s].bank_valid[slots[s].next_bank] <= 1'b0;
            slots[s].bank_low[slots[s].next_bank] <= slots[s].fetch_entry;
            slots[s].bank_high[slots[s].next_bank]   <= slots[s].fetch_entry +
                ENTRY_W'(data_slots_s3);
            slots[s].bank_offset[slots[s].next_bank] <= group_start_s3 -
                GROUP_W'(slots[s].fetch_entry);
            slots[s].next_bank <= !slots[s].next_bank;
            slots[s].fetch_entry <= slots[s].fetch_entry + ENTRY_W'(data_slots_s3);
            slots[s].fetch_left <= slots[s].fetch_left - ENTRY_W'(data_slots_s3);
            if (with_chain_s3) begin
              slots[s].chain_wait <= 1'b1;
            end else begin
              slots[s].fetch_addr <= next_addr_s3;
            end
            if (slots[s].page_new && chained_page_s3 && !last_group_s3) begin
              slots[s].chain_need     <= 1'b1;
              slots[s].chain_separate <= 1'b1;
              slots[s].chain_addr     <= chain_read_addr_s3;
              slots[s].chain_entry    <= chain_entry_s3;
            end
          end
        end

        // Follow the chain once the page is fetched
        if (!up && slots[s].chain_wait && slots[s].chain_valid && !slots[s].chain_need) begin
          slots[s].chain_wait     <= 1'b0;
          slots[s].chain_valid    <= 1'b0;
          slots[s].chain_separate <= 1'b0;
          slots[s].page_new       <= 1'b1;
          slots[s].fetch_addr     <= slots[s].chain_addr;
        end

        // Close, kill, release, report and free
        if (close_hit_s1[s]) begin
          slots[s].closed <= 1'b1;
          slots[s].killed <= 1'b1;
        end
        if (kill[s] || stop_hit_s1[s]) begin
          slots[s].killed <= 1'b1;
        end
        if (release_grant[s] && release_any) begin
          slots[s].released <= 1'b1;
          if (slots[s].first_failed) begin
            slots[s].reported <= 1'b1;
          end
        end
        if (report_grant[s] && report_start) begin
          slots[s].reported <= 1'b1;
        end
        if (free_grant[s] && free_any) begin
          slots[s].active <= 1'b0;
        end

        // Start a registered list
        if (reg_valid && reg_slot == LIST_SLOT_W'(s)) begin
          slots[s]            <= '0;
          slots[s].active     <= 1'b1;
          slots[s].page_new   <= 1'b1;
          slots[s].gen        <= slots[s].gen + 1'b1;
          slots[s].tag        <= reg_tag;
          slots[s].fn         <= reg_fn;
          slots[s].shift      <= reg_shift;
          slots[s].fetch_addr <= reg_prp2[HADDR_W-1:3];
          slots[s].fetch_left <= reg_entries;
        end
      end
    end
  end

endmodule
