// PRP list slots and list cache

module mbo_prp_list
  import mbo_pkg::*;
  import mbo_prp_walk_pkg::*;
#(
    parameter int NUM_SLOTS = LIST_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Registration of a list command
    input logic                    reg_valid,
    input logic [ LIST_SLOT_W-1:0] reg_slot,
    input logic [       TAG_W-1:0] reg_tag,
    input logic [        FN_W-1:0] reg_fn,
    input logic [WALK_SHIFT_W-1:0] reg_shift,
    // verilator lint_off UNUSEDSIGNAL
    // The parser has checked that PRP2 is qword aligned.
    input logic [     HADDR_W-1:0] reg_prp2,
    // verilator lint_on UNUSEDSIGNAL
    input logic [WALK_ENTRY_W-1:0] reg_entries,

    // Close from the completion engine
    input  logic             close_valid,
    output logic             close_ready,
    input  logic [TAG_W-1:0] close_tag,

    // Stop of a tag at its claim
    input logic             stop_valid,
    input logic [TAG_W-1:0] stop_tag,

    // Tags handed to the command stream and the mailbox
    input logic             cmd_hand_valid,
    input logic [TAG_W-1:0] cmd_hand_tag,
    input logic             mbx_hand_valid,
    input logic [TAG_W-1:0] mbx_hand_tag,

    // Function state
    input  logic [MAX_FUNCS-1:0] fn_disabling,
    output logic [MAX_FUNCS-1:0] fn_busy,

    // Generation of every slot for the chunk pipeline
    output logic [NUM_SLOTS-1:0][WALK_GEN_W-1:0] slot_gen,

    // Entry lookup
    // verilator lint_off UNUSEDSIGNAL
    // Below the full slot count the high bits of the slot index are never set.
    input  logic [ LIST_SLOT_W-1:0] lookup_next_slot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    lookup_valid,
    input  logic [ LIST_SLOT_W-1:0] lookup_slot,
    input  logic [  WALK_GEN_W-1:0] lookup_gen,
    input  logic [WALK_ENTRY_W-1:0] lookup_entry,
    output logic                    lookup_go,
    output logic [             1:0] lookup_status,
    output logic [             1:0] lookup_lane,
    output logic [     HDATA_W-1:0] lookup_rdata,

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

    // Walker records taken at the error port
    input logic             taken_valid,
    input logic [TAG_W-1:0] taken_tag,

    // Host port list reads
    output logic    ar_valid,
    input  logic    ar_ready,
    output mbo_ax_t ar,
    input  logic    r_valid,
    input  mbo_r_t  r
);

  localparam int ENTRY_W = WALK_ENTRY_W;
  localparam int GROUP_W = LIST_GROUP_W;
  localparam int LANE_W = LIST_LANE_W;
  localparam int BANKS = LIST_BANKS;
  localparam int BANK_W = LIST_BANK_W;
  localparam int SLOT_INDEX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int BANK_DEPTH = NUM_SLOTS * (LIST_GROUP_SLOTS / LIST_BEAT_SLOTS);
  localparam int BANK_ADDR_W = SLOT_INDEX_W + LIST_BEAT_W;

  mbo_list_slot_t                                  slots             [NUM_SLOTS];
  logic            [   NUM_SLOTS-1:0]              slot_open;
  logic            [   NUM_SLOTS-1:0]              fetch_request;
  logic            [SLOT_INDEX_W-1:0]              grant_slot;
  logic            [   LIST_ID_W-1:0]              id_pick;
  logic                                            id_available;
  logic                                            issue_busy;
  mbo_list_issue_t                                 issue;
  mbo_list_read_t                                  issue_read;
  mbo_list_beat_t                                  beat;
  logic                                            fill_pending;
  logic                                            fill_write;
  logic            [      BANK_W-1:0]              fill_bank;
  logic            [ BANK_ADDR_W-1:0]              fill_addr;
  logic            [     HDATA_W-1:0]              fill_data;

  logic            [   NUM_SLOTS-1:0]              close_hit_s1;
  logic                                            close_valid_s1;
  logic            [       TAG_W-1:0]              close_tag_s1;
  logic                                            close_busy;
  logic                                            close_busy_s1;
  logic                                            close_held_s1;
  logic            [   NUM_SLOTS-1:0]              stop_hit_s1;
  logic                                            stop_valid_s1;
  logic            [       TAG_W-1:0]              stop_tag_s1;
  logic            [   NUM_SLOTS-1:0]              hand_hit_s1;
  logic                                            cmd_hand_valid_s1;
  logic            [       TAG_W-1:0]              cmd_hand_tag_s1;
  logic                                            mbx_hand_valid_s1;
  logic            [       TAG_W-1:0]              mbx_hand_tag_s1;
  logic            [   NUM_SLOTS-1:0]              taken_hit_s1;
  logic                                            taken_valid_s1;
  logic            [       TAG_W-1:0]              taken_tag_s1;

  logic            [   NUM_SLOTS-1:0]              release_request;
  logic            [   NUM_SLOTS-1:0]              release_grant;
  logic            [SLOT_INDEX_W-1:0]              release_index;
  logic                                            release_any;
  logic            [   NUM_SLOTS-1:0]              free_request;
  logic            [   NUM_SLOTS-1:0]              free_grant;
  logic            [SLOT_INDEX_W-1:0]              free_index;
  logic                                            free_any;
  logic            [   NUM_SLOTS-1:0]              report_request;
  logic            [   NUM_SLOTS-1:0]              mark_request;
  logic            [   NUM_SLOTS-1:0]              report_due;
  logic            [   NUM_SLOTS-1:0]              report_grant;
  logic            [SLOT_INDEX_W-1:0]              report_index;
  logic                                            report_any;
  logic                                            report_start;
  logic            [   NUM_SLOTS-1:0]              kill;
  logic            [   NUM_SLOTS-1:0][  BANKS-1:0] bank_done;

  // verilator lint_off UNUSEDSIGNAL
  // The lookup reads the bank and error fields of the slot only.
  mbo_list_slot_t                                  lookup_state;
  // verilator lint_on UNUSEDSIGNAL
  logic            [       BANKS-1:0]              lookup_hit;
  logic            [      BANK_W-1:0]              lookup_bank;
  logic            [     GROUP_W-1:0]              lookup_position;
  logic            [       BANKS-1:0][GROUP_W-1:0] bank_position;
  logic                                            lookup_read;
  logic                                            lookup_ok;
  logic                                            lookup_blocked;
  logic            [      BANK_W-1:0]              lookup_bank_s1;
  logic            [       BANKS-1:0][HDATA_W-1:0] bank_rdata;

  // Export the generations
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_gen
    assign slot_gen[s] = slots[s].gen;
  end

  // Kill slots of closed tags and disabling functions
  // The close compares the tag against every live slot, which is a compare of the slot
  // registers and not a search of a RAM.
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

  // Note the handover of a released list command
  // The walker's own error record must follow the command on its output, and the parser can
  // hold a released command for as long as the back end or firmware holds the output, so the
  // record waits for the handover seen here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_hand_valid_s1 <= 1'b0;
      cmd_hand_tag_s1   <= '0;
      mbx_hand_valid_s1 <= 1'b0;
      mbx_hand_tag_s1   <= '0;
    end else begin
      cmd_hand_valid_s1 <= cmd_hand_valid;
      if (cmd_hand_valid) begin
        cmd_hand_tag_s1 <= cmd_hand_tag;
      end
      mbx_hand_valid_s1 <= mbx_hand_valid;
      if (mbx_hand_valid) begin
        mbx_hand_tag_s1 <= mbx_hand_tag;
      end
    end
  end

  // Note records taken at the error port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid_s1 <= 1'b0;
      taken_tag_s1   <= '0;
    end else begin
      taken_valid_s1 <= taken_valid;
      if (taken_valid) begin
        taken_tag_s1 <= taken_tag;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      taken_hit_s1[s] = taken_valid_s1 && slots[s].active && slots[s].record_out &&
          slots[s].tag == taken_tag_s1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      hand_hit_s1[s] = slots[s].active && slots[s].released &&
          ((cmd_hand_valid_s1 && slots[s].tag == cmd_hand_tag_s1) ||
           (mbx_hand_valid_s1 && slots[s].tag == mbx_hand_tag_s1));
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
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
    for (int s = 0; s < NUM_SLOTS; s++) begin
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
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slots[s].active && (slots[s].reads != '0 || !slots[s].released)) begin
        fn_busy[slots[s].fn] = 1'b1;
      end
    end
  end

  // Pick a slot that needs a list read
  // Three banks keep two groups ahead of the one being read, so the group after a short one is
  // already asked for when the lookups enter the short group. A slot registered for a function
  // that is already disabling is killed in its first cycle, so it is kept from the issue then.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      fetch_request[s] = slots[s].active && !slots[s].killed && !kill[s] &&
          (slots[s].chain_need || (slots[s].fetch_left != '0 && !slots[s].chain_wait &&
          !slots[s].bank_used[slots[s].next_bank] &&
          !(slots[s].error && slots[s].fetch_entry >= slots[s].error_entry)));
    end
  end


  // Issue list reads
  mbo_prp_list_issue #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_request(fetch_request),
      .grant_slot   (grant_slot),
      .grant_state  (slots[grant_slot]),
      .id_pick      (id_pick),
      .id_available (id_available),
      .busy         (issue_busy),
      .issue        (issue),
      .issue_read   (issue_read),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar           (ar)
  );

  // Check returning beats
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_open[s] = slots[s].active && !slots[s].killed;
    end
  end

  mbo_prp_list_read #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (issue.valid),
      .issue_read  (issue_read),
      .id_pick     (id_pick),
      .id_available(id_available),
      .slot_open   (slot_open),
      .slot_gen    (slot_gen),
      .r_valid     (r_valid),
      .r           (r),
      .beat        (beat),
      .fill_pending(fill_pending),
      .fill_write  (fill_write),
      .fill_bank   (fill_bank),
      .fill_addr   (fill_addr),
      .fill_data   (fill_data)
  );

  // Resolve the lookup at the head of the translation queue
  // The slot state is taken from a register loaded a cycle earlier. It can only be late by one
  // cycle, which delays a lookup but never serves a refilled bank, because a bank is refilled
  // only after a later lookup has moved past it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_state <= '0;
    end else begin
      lookup_state <= slots[SLOT_INDEX_W'(lookup_next_slot)];
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      lookup_hit[b] = lookup_state.bank_valid[b] && lookup_entry >= lookup_state.bank_low[b] &&
          lookup_entry < lookup_state.bank_high[b];
    end
  end

  assign lookup_bank = lookup_hit[0] ? BANK_W'(0) : (lookup_hit[1] ? BANK_W'(1) : BANK_W'(2));

  // Add every bank's offset in parallel with the compares, so only a select follows the hit
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_position[b] = GROUP_W'(lookup_entry) + lookup_state.bank_offset[b];
    end
  end

  assign lookup_position = bank_position[lookup_bank];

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
      end else if (lookup_hit != '0 && !lookup_blocked) begin
        lookup_go   = 1'b1;
        lookup_read = 1'b1;
        lookup_ok   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_read) begin
      lookup_lane    <= lookup_position[LANE_W-1:0];
      lookup_bank_s1 <= lookup_bank;
    end
  end

  // Keep the list cache
  // Each bank is its own single-port RAM, so a fill holds up only a lookup of the same bank.
  // The fill takes the port first, and the lookup waits one cycle.
  assign lookup_blocked = fill_pending && fill_bank == lookup_bank;

  for (genvar b = 0; b < BANKS; b++) begin : g_cache
    logic                   fill_here;
    logic                   read_here;
    logic [BANK_ADDR_W-1:0] bank_addr;

    assign fill_here = fill_write && fill_bank == BANK_W'(b);
    assign read_here = lookup_read && lookup_bank == BANK_W'(b);
    assign bank_addr = fill_here ? fill_addr :
        {SLOT_INDEX_W'(lookup_slot), lookup_position[GROUP_W-1:LANE_W]};

    mbo_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(HDATA_W)
    ) u_cache (
        .clk  (clk),
        .en   (fill_here || read_here),
        .we   (fill_here),
        .addr (bank_addr),
        .wdata(fill_data),
        .rdata(bank_rdata[b])
    );
  end

  assign lookup_rdata = bank_rdata[lookup_bank_s1];

  // Free a bank once a lookup has moved past it
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_done[s][b] = slots[s].bank_used[b] && slots[s].bank_valid[b] &&
            slots[s].consumed >= slots[s].bank_high[b];
      end
    end
  end

  // Pick releases, frees and error reports
  // A bad entry found after the report still marks the tag, because PRP Offset Invalid takes
  // precedence in the CQE status. The report and the mark are both sent after a stop or a close,
  // which hold the free, so a report held behind the error stream still reaches the CQE. Only a
  // disable drops the report, as the tag then ends without a CQE. A slot of a disabling function
  // is freed once its reads have returned, also after its release, because the parser closes a
  // release that still waits there and no close then follows.
  // A sent record keeps its slot, and with it the close of the tag, until the error port has
  // taken it. The merge FIFO can hold the record long after the walker handed it on, and the tag
  // must not be freed and reused while firmware has yet to see it.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      mark_request[s] = slots[s].entry_mark_due && slots[s].reported && !slots[s].first_failed;
      report_due[s] = slots[s].handed && slots[s].error && !slots[s].reported && !slots[s].disabled;
      release_request[s] = slots[s].active && !slots[s].killed && slots[s].first_done &&
          !slots[s].released && !kill[s] && !close_hit_s1[s];
      free_request[s] = slots[s].active && slots[s].reads == '0 && !slots[s].record_out &&
          !(mark_request[s] || report_due[s]) && !issue_busy &&
          (slots[s].closed || (slots[s].killed && (!slots[s].released || slots[s].disabled)));
      report_request[s] = slots[s].active && (mark_request[s] || report_due[s]);
    end
  end

  mbo_rr_arb #(
      .N(NUM_SLOTS)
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
      .N(NUM_SLOTS)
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
      .N(NUM_SLOTS)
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
        release_slot  <= LIST_SLOT_W'(release_index);
        release_error <= slots[release_index].first_failed;
        release_code  <= slots[release_index].entry_error ? ERR_LIST_ENTRY : ERR_LIST_READ;
      end
      if (free_any) begin
        free_slot <= LIST_SLOT_W'(free_index);
      end
    end
  end

  // Drive the error record and the data error
  // The record carries the earliest error found so far, and the data error is of the list kind
  // once any bad entry was seen. A mark after the report sends the data error alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid  <= 1'b0;
      err_record <= '0;
      derr_valid <= 1'b0;
      derr       <= '0;
    end else begin
      if (report_start) begin
        if (!slots[report_index].reported) begin
          err_valid            <= 1'b1;
          err_record           <= '0;
          err_record.code      <= slots[report_index].entry_error ? ERR_LIST_ENTRY : ERR_LIST_READ;
          err_record.fn        <= slots[report_index].fn;
          err_record.tag       <= slots[report_index].tag;
          err_record.tag_valid <= 1'b1;
        end
        derr_valid <= 1'b1;
        derr.tag   <= slots[report_index].tag;
        derr.kind  <= slots[report_index].entry_seen ? DERR_LIST : DERR_TRANSFER;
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
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slots[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic up;
        logic down;
        logic entry_new;
        up        = issue.valid && issue.slot == LIST_SLOT_W'(s);
        entry_new = 1'b0;
        down      = beat.valid && beat.last && beat.slot == LIST_SLOT_W'(s);
        if (up && !down) begin
          slots[s].reads <= slots[s].reads + 1'b1;
        end else if (down && !up) begin
          slots[s].reads <= slots[s].reads - 1'b1;
        end

        // Apply a returned beat
        if (beat.valid && beat.live && beat.slot == LIST_SLOT_W'(s)) begin
          logic               record;
          logic               record_entry;
          logic [ENTRY_W-1:0] record_index;
          record       = 1'b0;
          record_entry = 1'b0;
          record_index = '0;
          if (beat.read_error) begin
            record       = 1'b1;
            record_index = beat.read_error_entry;
          end else if (beat.bad_entry) begin
            record       = 1'b1;
            record_entry = 1'b1;
            record_index = beat.bad_entry_index;
          end else if (beat.chain_found && beat.chain_bad) begin
            record       = 1'b1;
            record_entry = 1'b1;
            record_index = beat.chain_entry;
          end
          if (record && beat.first) begin
            slots[s].first_failed <= 1'b1;
          end
          if (record && (!slots[s].error || record_index < slots[s].error_entry)) begin
            slots[s].error       <= 1'b1;
            slots[s].entry_error <= record_entry;
            slots[s].error_entry <= record_index;
          end

          // Note the first bad entry, which the tag's data error must carry
          entry_new = record_entry && !slots[s].entry_seen;
          if (entry_new) begin
            slots[s].entry_seen     <= 1'b1;
            slots[s].entry_mark_due <= 1'b1;
          end
          if (beat.chain_found && !beat.chain_bad) begin
            slots[s].chain_valid <= 1'b1;
            slots[s].chain_addr  <= beat.chain_addr;
          end
          if (beat.last && !beat.chain && !beat.read_error) begin
            slots[s].bank_valid[beat.bank] <= 1'b1;
          end
          if (beat.last && (beat.lead || (beat.first && (record || slots[s].first_failed)))) begin
            slots[s].first_done <= 1'b1;
          end
        end

        // Note how far the lookups have gone
        if (lookup_ok && lookup_slot == LIST_SLOT_W'(s) && lookup_entry > slots[s].consumed) begin
          slots[s].consumed <= lookup_entry;
        end
        for (int b = 0; b < BANKS; b++) begin
          if (bank_done[s][b]) begin
            slots[s].bank_used[b]  <= 1'b0;
            slots[s].bank_valid[b] <= 1'b0;
          end
        end

        // Issue a group or the chain read
        if (up) begin
          if (issue.chain) begin
            slots[s].chain_need <= 1'b0;
          end else begin
            slots[s].page_new <= 1'b0;
            slots[s].started <= 1'b1;
            slots[s].led <= slots[s].led || issue.lead;
            slots[s].bank_used[slots[s].next_bank] <= 1'b1;
            slots[s].bank_valid[slots[s].next_bank] <= 1'b0;
            slots[s].bank_low[slots[s].next_bank] <= slots[s].fetch_entry;
            slots[s].bank_high[slots[s].next_bank]   <= slots[s].fetch_entry +
                ENTRY_W'(issue.data_slots);
            slots[s].bank_offset[slots[s].next_bank] <= issue.group_start -
                GROUP_W'(slots[s].fetch_entry);
            slots[s].next_bank <= (slots[s].next_bank == BANK_W'(BANKS - 1)) ? '0 :
                slots[s].next_bank + 1'b1;
            slots[s].fetch_entry <= slots[s].fetch_entry + ENTRY_W'(issue.data_slots);
            slots[s].fetch_left <= slots[s].fetch_left - ENTRY_W'(issue.data_slots);
            if (issue.with_chain) begin
              slots[s].chain_wait <= 1'b1;
            end else begin
              slots[s].fetch_addr <= issue.next_addr;
            end
            if (slots[s].page_new && issue.chained_page && !issue.last_group) begin
              slots[s].chain_need     <= 1'b1;
              slots[s].chain_separate <= 1'b1;
              slots[s].chain_addr     <= issue.chain_read_addr;
              slots[s].chain_entry    <= issue.chain_entry;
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
        if (slots[s].active && fn_disabling[slots[s].fn]) begin
          slots[s].disabled <= 1'b1;
        end
        if (release_grant[s] && release_any) begin
          slots[s].released <= 1'b1;
          if (slots[s].first_failed) begin
            slots[s].reported <= 1'b1;
          end
        end
        if (hand_hit_s1[s]) begin
          slots[s].handed <= 1'b1;
        end
        // Keep the mark due when a bad entry arrives as the report starts with the older kind
        if (report_grant[s] && report_start) begin
          slots[s].reported <= 1'b1;
          if (!slots[s].reported) begin
            slots[s].record_out <= 1'b1;
          end
          if (!entry_new) begin
            slots[s].entry_mark_due <= 1'b0;
          end
        end
        if (taken_hit_s1[s]) begin
          slots[s].record_out <= 1'b0;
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
