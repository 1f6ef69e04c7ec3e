// PRP walker types

package mbo_prp_walk_pkg;
  import mbo_pkg::*;

  // Walker widths
  localparam int WALK_ENTRY_W = 10;
  localparam int WALK_GEN_W = 4;
  localparam int WALK_SHIFT_W = 3;

  // List slot geometry
  localparam int LIST_QADDR_W = HADDR_W - 3;
  localparam int LIST_PAGE_SLOT_W = 9 + MPS_MAX;
  localparam int LIST_GROUP_SLOTS = CHUNK_BYTES / 8;
  localparam int LIST_GROUP_W = $clog2(LIST_GROUP_SLOTS);
  localparam int LIST_BEAT_SLOTS = HBEAT_BYTES / 8;
  localparam int LIST_LANE_W = $clog2(LIST_BEAT_SLOTS);
  localparam int LIST_BEAT_W = LIST_GROUP_W - LIST_LANE_W;
  localparam int LIST_ID_W = $clog2(ID_WALK_NUM);
  localparam int LIST_BANKS = 3;
  localparam int LIST_BANK_W = 2;
  localparam int LIST_READS_W = 3;

  // State of one list slot
  typedef struct packed {
    logic                                    active;
    logic                                    started;
    logic                                    led;
    logic                                    released;
    logic                                    handed;
    logic                                    killed;
    logic                                    disabled;
    logic                                    closed;
    logic                                    first_done;
    logic                                    first_failed;
    logic                                    error;
    logic                                    entry_error;
    logic                                    entry_seen;
    logic                                    entry_mark_due;
    logic                                    reported;
    logic                                    record_out;
    logic                                    page_new;
    logic                                    chain_wait;
    logic                                    chain_need;
    logic                                    chain_separate;
    logic                                    chain_valid;
    logic [LIST_BANK_W-1:0]                  next_bank;
    logic [LIST_BANKS-1:0]                   bank_used;
    logic [LIST_BANKS-1:0]                   bank_valid;
    logic [WALK_GEN_W-1:0]                   gen;
    logic [TAG_W-1:0]                        tag;
    logic [FN_W-1:0]                         fn;
    logic [WALK_SHIFT_W-1:0]                 shift;
    logic [LIST_QADDR_W-1:0]                 fetch_addr;
    logic [WALK_ENTRY_W-1:0]                 fetch_left;
    logic [WALK_ENTRY_W-1:0]                 fetch_entry;
    logic [LIST_QADDR_W-1:0]                 chain_addr;
    logic [WALK_ENTRY_W-1:0]                 chain_entry;
    logic [LIST_BANKS-1:0][WALK_ENTRY_W-1:0] bank_low;
    logic [LIST_BANKS-1:0][WALK_ENTRY_W-1:0] bank_high;
    logic [LIST_BANKS-1:0][LIST_GROUP_W-1:0] bank_offset;
    logic [WALK_ENTRY_W-1:0]                 error_entry;
    logic [WALK_ENTRY_W-1:0]                 consumed;
    logic [LIST_READS_W-1:0]                 reads;
  } mbo_list_slot_t;

  // Context of one list read in flight
  typedef struct packed {
    logic                    valid;
    logic                    chain;
    logic                    carries_chain;
    logic                    first;
    logic                    lead;
    logic [LIST_BANK_W-1:0]  bank;
    logic [LIST_SLOT_W-1:0]  slot;
    logic [WALK_GEN_W-1:0]   gen;
    logic [WALK_SHIFT_W-1:0] shift;
    logic [LIST_GROUP_W-1:0] start;
    logic [LIST_GROUP_W:0]   count;
    logic [WALK_ENTRY_W-1:0] low;
    logic [LIST_BEAT_W-1:0]  beat;
  } mbo_list_read_t;

  // Shape of an issued read, applied to its slot
  typedef struct packed {
    logic                    valid;
    logic [LIST_SLOT_W-1:0]  slot;
    logic                    chain;
    logic                    lead;
    logic                    last_group;
    logic                    chained_page;
    logic                    with_chain;
    logic [LIST_GROUP_W-1:0] group_start;
    logic [LIST_GROUP_W:0]   data_slots;
    logic [LIST_QADDR_W-1:0] next_addr;
    logic [LIST_QADDR_W-1:0] chain_read_addr;
    logic [WALK_ENTRY_W-1:0] chain_entry;
  } mbo_list_issue_t;

  // Result of one beat, applied to its slot a cycle later
  typedef struct packed {
    logic                    valid;
    logic                    live;
    logic [LIST_SLOT_W-1:0]  slot;
    logic                    last;
    logic                    first;
    logic                    lead;
    logic [LIST_BANK_W-1:0]  bank;
    logic                    chain;
    logic                    read_error;
    logic [WALK_ENTRY_W-1:0] read_error_entry;
    logic                    bad_entry;
    logic [WALK_ENTRY_W-1:0] bad_entry_index;
    logic                    chain_found;
    logic                    chain_bad;
    logic [LIST_QADDR_W-1:0] chain_addr;
    logic [WALK_ENTRY_W-1:0] chain_entry;
  } mbo_list_beat_t;

  // Translation waiting for its list entry
  typedef struct packed {
    mbo_chunk_rsp_t          rsp;
    logic                    to_wr;
    logic                    lookup;
    logic [LIST_SLOT_W-1:0]  slot;
    logic [WALK_GEN_W-1:0]   gen;
    logic [WALK_ENTRY_W-1:0] entry;
  } mbo_walk_xlat_t;

  // Derive the list page geometry
  function automatic logic [LIST_PAGE_SLOT_W-1:0] list_page_slot_mask(
      input logic [WALK_SHIFT_W-1:0] shift);
    case (shift)
      3'd0: list_page_slot_mask = LIST_PAGE_SLOT_W'((1 << 9) - 1);
      3'd1: list_page_slot_mask = LIST_PAGE_SLOT_W'((1 << 10) - 1);
      3'd2: list_page_slot_mask = LIST_PAGE_SLOT_W'((1 << 11) - 1);
      3'd3: list_page_slot_mask = LIST_PAGE_SLOT_W'((1 << 12) - 1);
      default: list_page_slot_mask = LIST_PAGE_SLOT_W'((1 << LIST_PAGE_SLOT_W) - 1);
    endcase
  endfunction

  function automatic logic [HADDR_W-1:0] list_page_byte_mask(input logic [WALK_SHIFT_W-1:0] shift);
    list_page_byte_mask = HADDR_W'({list_page_slot_mask(shift), 3'b111});
  endfunction

endpackage
