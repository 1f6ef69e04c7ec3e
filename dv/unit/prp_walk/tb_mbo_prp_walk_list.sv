// PRP walker list testbench

module tb_mbo_prp_walk_list
  import mbo_pkg::*;
#(
    // Sizes of the walker, reduced for the layout size
    parameter int NUM_IO_TAGS = IO_TAGS,
    parameter int NUM_LIST_SLOTS = LIST_SLOTS
);

  // Waive unused bits for the whole bench. Model variables are plain ints wider than the
  // fields they feed.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int FUNCS = SRIOV_FUNCS;
  localparam int TAGS = num_tags_of(FUNCS);
  localparam int RANDOM_CYCLES = 1000000;
  localparam int TAG_POOL = 96;
  localparam int HOST_LATENCY = 460;
  localparam int WAIT_LIMIT = 64;
  localparam int SHORT_WAIT_LIMIT = 8;
  localparam int IDLE_TIMEOUT = 20000;
  localparam int HAND_HOLD = 300;
  localparam int LATE_HAND = 20;

  localparam int SLOT_FREE = 0;
  localparam int SLOT_BUSY = 1;
  localparam int SLOT_DRAIN = 2;

  localparam int ERR_MODE_NONE = 0;
  localparam int ERR_MODE_ENTRY = 1;
  localparam int ERR_MODE_CHAIN = 2;
  localparam int ERR_MODE_READ_FIRST = 3;
  localparam int ERR_MODE_READ_LATER = 4;
  localparam int ERR_MODE_READ_CHAIN = 5;

  // Settings read by the walker include
  localparam string BENCH = "tb_mbo_prp_walk_list";
  localparam int IOQ_PER_FUNC = SRIOV_IOQ_PER_FUNC;
  localparam int WATCHDOG_CYCLES = 5_000_000;

  `include "dv/unit/prp_walk/tb_mbo_prp_walk_dut.svh"

  // Note a close taken at this edge
  always @(posedge clk) close_taken <= cpl_walk_close_valid && walk_cpl_close_ready;

  // Expected chunk answer with its accept cycle
  typedef struct {
    mbo_chunk_rsp_t rsp;
    int             cycle;
    int             page;
    bit             timed;
  } expect_t;

  // Handover of a released command on the command stream or the mailbox
  typedef struct {
    int tag;
    int due;
  } hand_t;

  // Walker record on its way to the error port
  typedef struct {
    int tag;
    int due;
  } port_record_t;

  // List read held by the host responder
  typedef struct {
    longint unsigned addr;
    int              beats;
    int              sent;
    int              ready;
    int              owner;
    int              order;
  } host_read_t;

  // Host memory by qword address
  logic            [63:0] memory                   [longint unsigned];
  int                     needed_by                [longint unsigned];
  bit                     poisoned                 [longint unsigned];
  int                     first_beats              [longint unsigned];

  // Command model per tag
  bit                     live                     [       TAGS];
  bit                     registered               [       TAGS];
  bit                     is_list                  [       TAGS];
  bit                     to_wr                    [       TAGS];
  bit                     released                 [       TAGS];
  bit                     first_failed             [       TAGS];
  bit                     entry_kind               [       TAGS];
  bit                     record_due               [       TAGS];
  bit                     record_seen              [       TAGS];
  bit                     derr_seen                [       TAGS];
  bit                     mark_due                 [       TAGS];
  bit                     kind_open                [       TAGS];
  bit                     record_optional          [       TAGS];
  bit                     close_early              [       TAGS];
  bit                     close_sent               [       TAGS];
  bit                     disabled                 [       TAGS];
  bit                     handed                   [       TAGS];
  int                     hand_cycle               [       TAGS];
  int                     release_cycle            [       TAGS];
  int                     slot_of                  [       TAGS];
  int                     fn_of                    [       TAGS];
  int                     mps_of                   [       TAGS];
  int                     length_of                [       TAGS];
  int                     cursor_of                [       TAGS];
  int                     error_index              [       TAGS];
  int                     first_pending            [       TAGS];
  int                     reads_open               [       TAGS];
  int                     pending_rsp              [       TAGS];
  int                     done_cycle               [       TAGS];
  longint unsigned        prp1_of                  [       TAGS];
  longint unsigned        prp2_of                  [       TAGS];
  longint unsigned        pages_of                 [       TAGS]      [$];
  longint unsigned        owned_qwords             [       TAGS]      [$];

  int                     slot_state               [NUM_LIST_SLOTS];
  int                     slot_tag                 [NUM_LIST_SLOTS];
  int                     tag_pool                 [   TAG_POOL];

  expect_t                expect_rd                [          $];
  expect_t                expect_wr                [          $];
  hand_t                  cmd_hands                [          $];
  hand_t                  mbx_hands                [          $];
  port_record_t           port_records             [          $];
  host_read_t             host_reads               [ID_WALK_NUM]      [$];

  longint unsigned        list_next;
  int                     cycle;
  int                     host_latency_min;
  int                     host_latency_max;
  int                     r_busy_percent;
  int                     ar_busy_percent;
  bit                     timing_mode;
  bit                     movers_paused;
  int                     fn_disabled;
  int                     disable_started;
  int                     wait_requests;
  int                     wait_cycles;
  int                     timed_requests;
  int                     latency_max;
  int                     transfer_latency_min;
  int                     transfer_latency_max;
  int                     timed_chain_slot;
  int                     model_first_entries;
  int                     model_next_entries;
  int                     hand_delay_fixed;
  bit                     directed_mode;
  bit                     hold_on;
  bit                     err_hold;
  bit                     err_steady;
  bit                     port_hold;
  int                     order_marks;
  int                     race_marks;
  longint unsigned        hold_block;
  int                     hold_cycles;

  // Coverage counts
  int                     cov_lists;
  int                     cov_chained;
  int                     cov_three_pages;
  int                     cov_chain_offset;
  int                     cov_one_entry_group;
  int                     cov_last_slot_data;
  int                     cov_err                  [          6];
  int                     cov_release_error;
  int                     cov_records;
  int                     cov_records_late;
  int                     cov_close_in_flight;
  int                     cov_stops;
  int                     cov_stop_refused;
  int                     stop_cycle_of            [       TAGS];
  int                     cov_stop_in_flight;
  int                     stop_close_tag;
  int                     stop_close_due;
  int                     cov_disable_in_flight;
  int                     cov_disables;
  int                     cov_reorder;
  int                     cov_interleave;
  int                     cov_error_chunks;
  int                     cov_closed_after_disable;
  int                     cov_closed_after_enable;
  int                     enable_cycle             [  MAX_FUNCS];
  int                     cov_page_size            [          5];
  int                     last_r_id;
  bit                     last_r_mid;
  int                     timed_tag;
  bit                     ar_waiting;
  int                     close_cycle              [       TAGS];
  bit                     draining;
  int                     read_order;
  int                     model_page;
  int                     request_gap;
  int                     next_request;
  int                     close_request;
  int                     cov_close_held;
  int                     cov_close_behind_port;
  bit                     close_taken;
  bit                     register_pending;
  mbo_prp_reg_t           register_entry;
  int                     cov_marks;

  function automatic logic [63:0] read_qword(input longint unsigned qword);
    if (memory.exists(qword)) return memory[qword];
    return 64'hBAD0_0000_0000_0007 ^ (64'(qword) << 12);
  endfunction

  function automatic longint unsigned random_page(input longint unsigned page);
    return ({$urandom(), $urandom()} & 64'h00FF_FFFF_FFFF_FFFF) & ~(page - 1);
  endfunction

  function automatic longint unsigned new_list_page();
    longint unsigned base;
    base      = list_next;
    list_next = list_next + 64'h2_0000;
    return base;
  endfunction

  // Lay out a PRP list in host memory from the specification
  // The list holds the addresses of pages 2 to n in order. When more entries remain than fit in
  // the rest of a list page, the page's last slot points to the next list page. The model
  // returns, for every slot the walker needs, its qword address and the number of data
  // entries that precede it.
  task automatic build_list(input int tag, input int first_slot, input int err_mode);
    longint unsigned page;
    longint unsigned slots;
    longint unsigned qword;
    longint unsigned chain_qwords [$];
    int              chain_before [$];
    longint unsigned slot_qwords  [$];
    int              slot_before  [$];
    bit              slot_is_chain[$];
    int              entries;
    int              remaining;
    int              done;
    int              list_pages;
    int              target;
    longint unsigned first_block;
    page         = 64'd4096 << mps_of[tag];
    slots        = page / 8;
    entries      = pages_of[tag].size();
    remaining    = entries;
    done         = 0;
    list_pages   = 1;
    qword        = (new_list_page() + 8 * longint'(first_slot)) >> 3;
    prp2_of[tag] = qword << 3;
    while (remaining > 0) begin
      longint unsigned left;
      left = slots - (qword % slots);
      if (longint'(remaining) > left) begin
        longint unsigned next;
        for (longint unsigned i = 0; i < left - 1; i++) begin
          memory[qword+i] = pages_of[tag][done];
          slot_qwords.push_back(qword + i);
          slot_before.push_back(done);
          slot_is_chain.push_back(1'b0);
          done++;
        end
        remaining -= int'(left - 1);
        next = new_list_page();
        if (timing_mode && timed_chain_slot >= 0) begin
          next = next + 8 * longint'(timed_chain_slot);
        end else if (!timing_mode && !directed_mode && pick(3) == 0) begin
          next = next + 8 * longint'(pick(int'(slots) - 1));
          cov_chain_offset++;
        end
        memory[qword+left-1] = next;
        slot_qwords.push_back(qword + left - 1);
        slot_before.push_back(done);
        slot_is_chain.push_back(1'b1);
        chain_qwords.push_back(qword + left - 1);
        chain_before.push_back(done);
        qword = next >> 3;
        list_pages++;
      end else begin
        for (int i = 0; i < remaining; i++) begin
          memory[qword+longint'(i)] = pages_of[tag][done];
          slot_qwords.push_back(qword + longint'(i));
          slot_before.push_back(done);
          slot_is_chain.push_back(1'b0);
          done++;
        end
        if (longint'(remaining) == left) cov_last_slot_data++;
        remaining = 0;
      end
    end
    if (list_pages > 1) cov_chained++;
    if (list_pages > 2) cov_three_pages++;
    foreach (slot_qwords[i]) begin
      needed_by[slot_qwords[i]] = tag;
      owned_qwords[tag].push_back(slot_qwords[i]);
    end

    // Note the first group
    first_block = slot_qwords[0] >> 6;
    first_pending[tag] = 0;
    foreach (slot_qwords[i]) begin
      if ((slot_qwords[i] >> 6) == first_block && !first_beats.exists(slot_qwords[i] >> 2)) begin
        first_beats[slot_qwords[i]>>2] = tag;
        first_pending[tag]++;
      end
    end
    // Count the data entries of the first group and of the group the first chain leads to
    model_first_entries = 0;
    model_next_entries  = 0;
    foreach (slot_qwords[i]) begin
      if ((slot_qwords[i] >> 6) == first_block && !slot_is_chain[i]) model_first_entries++;
    end
    if (chain_qwords.size() != 0) begin
      longint unsigned next_block;
      bit              after;
      after      = 1'b0;
      next_block = 0;
      foreach (slot_qwords[i]) begin
        if (after && next_block == 0) next_block = (slot_qwords[i] >> 6) + 1;
        if (after && (slot_qwords[i] >> 6) + 1 == next_block && !slot_is_chain[i]) begin
          model_next_entries++;
        end
        if (slot_qwords[i] == chain_qwords[0]) after = 1'b1;
      end
    end

    if (first_pending[tag] == 1 && slot_qwords.size() > 1 &&
        (slot_qwords[1] >> 6) != first_block) begin
      cov_one_entry_group++;
    end

    // Inject at most one error
    error_index[tag]  = -1;
    entry_kind[tag]   = 1'b0;
    first_failed[tag] = 1'b0;
    if (err_mode == ERR_MODE_ENTRY && chain_qwords.size() != 0 && pick(2) == 0) begin
      err_mode = ERR_MODE_CHAIN;
    end
    if (err_mode == ERR_MODE_READ_LATER && chain_qwords.size() != 0 && pick(3) == 0) begin
      err_mode = ERR_MODE_READ_CHAIN;
    end
    if (err_mode == ERR_MODE_CHAIN && chain_qwords.size() == 0) err_mode = ERR_MODE_ENTRY;
    if (err_mode == ERR_MODE_READ_CHAIN && chain_qwords.size() == 0) err_mode = ERR_MODE_READ_LATER;
    case (err_mode)
      ERR_MODE_ENTRY: begin
        target = pick(entries);
        foreach (slot_qwords[i]) begin
          if (!slot_is_chain[i] && slot_before[i] == target) begin
            memory[slot_qwords[i]] = memory[slot_qwords[i]] | (64'd1 << (3 + pick(9)));
            if ((slot_qwords[i] >> 6) == first_block) first_failed[tag] = 1'b1;
          end
        end
        error_index[tag] = target;
        entry_kind[tag]  = 1'b1;
      end
      ERR_MODE_CHAIN: begin
        target = pick(chain_qwords.size());
        memory[chain_qwords[target]] = memory[chain_qwords[target]] | 64'(1 + pick(7));
        error_index[tag] = chain_before[target];
        entry_kind[tag] = 1'b1;
        if ((chain_qwords[target] >> 6) == first_block) first_failed[tag] = 1'b1;
      end
      ERR_MODE_READ_FIRST, ERR_MODE_READ_LATER, ERR_MODE_READ_CHAIN: begin
        longint unsigned victim;
        longint unsigned block;
        if (err_mode == ERR_MODE_READ_FIRST) begin
          victim = slot_qwords[pick(first_pending[tag])];
        end else if (err_mode == ERR_MODE_READ_CHAIN) begin
          victim = chain_qwords[pick(chain_qwords.size())];
        end else begin
          victim = slot_qwords[pick(slot_qwords.size())];
        end
        poisoned[victim>>2] = 1'b1;
        block = victim >> 6;
        foreach (slot_qwords[i]) begin
          if ((slot_qwords[i] >> 6) == block) begin
            error_index[tag] = slot_before[i];
            break;
          end
        end
        if (block == first_block) first_failed[tag] = 1'b1;
      end
      default: ;
    endcase
    if (err_mode != ERR_MODE_NONE) cov_err[err_mode]++;
  endtask

  // Translate the next chunk from the PRP rules
  function automatic mbo_chunk_rsp_t model_chunk(input int unsigned tag,
                                                 input int unsigned max_bytes);
    mbo_chunk_rsp_t  rsp;
    longint unsigned page;
    longint unsigned first_bytes;
    longint unsigned cursor;
    longint unsigned to_page;
    longint unsigned addr;
    int unsigned     page_number;
    int unsigned     left;
    int unsigned     length;
    bit              failed;
    rsp     = '0;
    rsp.tag = TAG_W'(tag);
    if (tag >= TAGS || !live[tag] || cursor_of[tag] == length_of[tag]) begin
      rsp.status = CHUNK_CLOSED;
      if (tag < TAGS && disabled[tag]) begin
        cov_closed_after_disable++;
        if (!ctrl_all_fn_state[fn_of[tag]].disabling) cov_closed_after_enable++;
      end
      return rsp;
    end
    page        = 64'd4096 << mps_of[tag];
    first_bytes = page - (prp1_of[tag] % page);
    cursor      = longint'(cursor_of[tag]);
    failed      = 1'b0;
    model_page  = 0;
    if (cursor < first_bytes) begin
      addr    = prp1_of[tag] + cursor;
      to_page = first_bytes - cursor;
    end else begin
      page_number = int'((cursor - first_bytes) / page) + 1;
      model_page  = page_number;
      to_page     = page - ((cursor - first_bytes) % page);
      addr        = pages_of[tag][page_number-1] + (page - to_page);
      failed      = error_index[tag] >= 0 && int'(page_number - 1) >= error_index[tag];
    end
    left   = length_of[tag] - cursor_of[tag];
    length = min2(max_bytes, left);
    length = min2(length, int'(to_page));
    length = min2(length, 512 - int'(addr % 512));
    cursor_of[tag] += length;
    rsp.fn = FN_W'(fn_of[tag]);
    if (failed) begin
      rsp.status = CHUNK_ERROR;
      cov_error_chunks++;
      return rsp;
    end
    rsp.addr   = addr;
    rsp.length = CHUNK_W'(length);
    rsp.last   = cursor_of[tag] == length_of[tag];
    rsp.status = CHUNK_OK;
    return rsp;
  endfunction

  // Compare one response
  task automatic check_rsp(input string client, input mbo_chunk_rsp_t got, ref expect_t queue[$]);
    expect_t want;
    int      latency;
    if (unrequested(client, got, queue.size())) return;
    want = queue.pop_front();
    pending_rsp[want.rsp.tag]--;

    // Accept a refusal of a chunk asked before its tag's stop, and require a list lookup left
    // waiting at the stop to be refused rather than served later
    if (want.rsp.tag < TAGS && stop_cycle_of[want.rsp.tag] >= 0 &&
        want.cycle <= stop_cycle_of[want.rsp.tag]) begin
      if (got.tag == want.rsp.tag && got.status == CHUNK_CLOSED) begin
        if (want.rsp.status != CHUNK_CLOSED) cov_stop_refused++;
        want.rsp = got;
      end else if (want.page != 0 && got.status == CHUNK_OK &&
                   cycle > stop_cycle_of[want.rsp.tag] + 8) begin
        $display("ERROR cycle %0d tag %0d list chunk served %0d cycles after its stop", cycle,
                 got.tag, cycle - stop_cycle_of[want.rsp.tag]);
        errors++;
      end
    end
    if (chunk_differs(got, want.rsp)) begin
      $display(
          "ERROR %s cycle %0d tag %0d: got st %0d addr %h len %0d last %0d, want st %0d addr %h len %0d last %0d",
          client, cycle, got.tag, got.status, got.addr, got.length, got.last, want.rsp.status,
          want.rsp.addr, want.rsp.length, want.rsp.last);
      errors++;
    end
    latency = cycle - want.cycle;
    if (want.timed) begin
      timed_requests++;
      if (latency > latency_max) latency_max = latency;
      if (latency < transfer_latency_min) transfer_latency_min = latency;
      if (latency > transfer_latency_max) transfer_latency_max = latency;
      if (latency > WAIT_LIMIT) begin
        if (wait_requests < 20) begin
          $display("tb_mbo_prp_walk_list: cycle %0d tag %0d chunk of page %0d waited %0d cycles",
                   cycle, got.tag, want.page, latency);
        end
        wait_requests++;
        wait_cycles += latency;
      end
    end
    checked++;
  endtask

  // Release a command and note its end
  function automatic bit transfer_done(input int tag);
    return cursor_of[tag] == length_of[tag] && pending_rsp[tag] == 0;
  endfunction

  // Draw a data tag for a mover
  function automatic int pick_tag(input bit wr, input int previous);
    int candidate;
    if (previous >= 0 && live[previous] && released[previous] && to_wr[previous] == wr &&
        !close_early[previous] &&
        cursor_of[previous] != length_of[previous] && !first_failed[previous] && pick(
            10
        ) < 8) begin
      return previous;
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      candidate = tag_pool[pick(TAG_POOL)];
      if (!registered[candidate] || !released[candidate] || to_wr[candidate] != wr ||
          first_failed[candidate] || close_early[candidate]) begin
        continue;
      end
      if (live[candidate] && cursor_of[candidate] != length_of[candidate]) return candidate;
      if (!live[candidate] && pick(disabled[candidate] ? 2 : 8) == 0) return candidate;
    end
    return -1;
  endfunction

  function automatic int request_max();
    int roll;
    roll = pick(100);
    if (roll < 55) return 512;
    if (roll < 80) return 4 * (1 + pick(128));
    return 1 + pick(512);
  endfunction

  // Draw a new command
  task automatic new_command(input int tag, input int slot, input bit list,
                             output mbo_prp_reg_t entry);
    longint unsigned page;
    longint unsigned offset;
    int              pages;
    int              mps;
    int              roll;
    int              first_slot;
    int              err_mode;
    int              length;
    longint unsigned slots;
    roll = pick(100);
    mps = (roll < 65) ? 0 : (roll < 75) ? 1 : (roll < 83) ? 2 : (roll < 88) ? 3 : 4;
    page = 64'd4096 << mps;
    slots = page / 8;
    offset = (pick(3) == 0) ? 0 : 4 * longint'(pick(int'(page / 4)));
    if (list) begin
      int max_pages;
      max_pages = int'((64'd2097152 + offset + page - 1) / page);
      roll = pick(100);
      if (roll < 70) pages = 3 + pick(min2(22, max_pages - 2));
      else if (roll < 90) pages = 3 + pick(max_pages - 2);
      else pages = max_pages;
      if (pages > max_pages) pages = max_pages;
      if (pages < 3) pages = 3;
      begin
        longint unsigned low;
        longint unsigned high;
        low  = longint'(pages - 1) * page - offset + 1;
        high = longint'(pages) * page - offset;
        if (high > 64'd2097152) high = 64'd2097152;
        length = int'(low) + pick(int'(high - low) + 1);
      end
      pages = int'((longint'(length) + offset + page - 1) / page);
    end else begin
      pages  = 1 + pick(2);
      length = 1 + pick(int'(page * pages - offset));
      pages  = int'((longint'(length) + offset + page - 1) / page);
    end

    registered[tag]      = 1'b1;
    live[tag]            = 1'b1;
    stop_cycle_of[tag]   = -1;
    is_list[tag]         = list;
    to_wr[tag]           = pick(2);
    released[tag]        = !list;
    record_due[tag]      = 1'b0;
    record_seen[tag]     = 1'b0;
    derr_seen[tag]       = 1'b0;
    record_optional[tag] = 1'b0;
    close_sent[tag]      = 1'b0;
    disabled[tag]        = 1'b0;
    handed[tag]          = !list;
    close_early[tag]     = list && pick(10) == 0;
    slot_of[tag]         = slot;
    fn_of[tag]           = pick(FUNCS);
    if (fn_of[tag] == fn_disabled) fn_of[tag] = (fn_of[tag] + 1) % FUNCS;
    mps_of[tag]        = mps;
    length_of[tag]     = length;
    cursor_of[tag]     = 0;
    error_index[tag]   = -1;
    first_failed[tag]  = 1'b0;
    first_pending[tag] = 0;
    reads_open[tag]    = 0;
    pending_rsp[tag]   = 0;
    done_cycle[tag]    = 0;
    prp1_of[tag]       = random_page(page) | offset;
    prp2_of[tag]       = 0;
    pages_of[tag].delete();
    owned_qwords[tag].delete();
    cov_page_size[mps]++;
    for (int i = 1; i < pages; i++) pages_of[tag].push_back(random_page(page));
    if (pages == 2) prp2_of[tag] = pages_of[tag][0];

    if (list) begin
      cov_lists++;
      roll = pick(100);
      if (roll < 25) first_slot = 0;
      else if (roll < 40) first_slot = 64 * pick(int'(slots / 64)) + 63;
      else if (roll < 50) first_slot = int'(slots) - (pages - 1);
      else if (roll < 70) first_slot = int'(slots) - 1 - pick(64);
      else first_slot = pick(int'(slots));
      if (first_slot < 0) first_slot = pick(int'(slots));
      err_mode = ERR_MODE_NONE;
      if (!close_early[tag]) begin
        roll = pick(100);
        if (roll < 6) err_mode = ERR_MODE_ENTRY;
        else if (roll < 10) err_mode = ERR_MODE_CHAIN;
        else if (roll < 14) err_mode = ERR_MODE_READ_FIRST;
        else if (roll < 19) err_mode = ERR_MODE_READ_LATER;
        else if (roll < 23) err_mode = ERR_MODE_READ_CHAIN;
      end
      build_list(tag, first_slot, err_mode);
      record_due[tag] = error_index[tag] >= 0 && !first_failed[tag];
    end

    entry           = '0;
    entry.tag       = TAG_W'(tag);
    entry.fn        = FN_W'(fn_of[tag]);
    entry.prp1      = prp1_of[tag];
    entry.prp2      = prp2_of[tag];
    entry.length    = LEN_W'(length);
    entry.mps       = MPS_W'(mps);
    entry.list      = list;
    entry.list_slot = LIST_SLOT_W'(slot);
  endtask

  // Forget the list of a freed slot
  task automatic forget_list(input int tag);
    foreach (owned_qwords[tag][i]) begin
      if (needed_by.exists(owned_qwords[tag][i]) && needed_by[owned_qwords[tag][i]] == tag) begin
        needed_by.delete(owned_qwords[tag][i]);
      end
    end
    owned_qwords[tag].delete();
  endtask

  // Check a list read request
  task automatic check_ar(input mbo_ax_t request, input bit fresh);
    int owner;
    owner = -1;
    if (request.id < HID_W'(ID_WALK_BASE) || request.addr[4:0] != 0 ||
        32'(request.addr[8:5]) + 32'(request.len) > 15) begin
      $display("ERROR cycle %0d list read id %0d addr %h len %0d malformed", cycle, request.id,
               request.addr, request.len);
      errors++;
    end
    for (int beat = 0; beat <= int'(request.len); beat++) begin
      int beat_owner;
      beat_owner = -1;
      for (int lane = 0; lane < 4; lane++) begin
        longint unsigned qword;
        qword = (request.addr >> 3) + longint'(4 * beat + lane);
        if (needed_by.exists(qword)) beat_owner = needed_by[qword];
      end
      if (beat_owner < 0 || (owner >= 0 && beat_owner != owner)) begin
        $display("ERROR cycle %0d list read %h beat %0d holds no needed entry", cycle,
                 request.addr, beat);
        errors++;
      end
      if (beat == 0) owner = beat_owner;
    end
    if (owner >= 0) begin
      if (int'(request.fn) != fn_of[owner]) begin
        $display("ERROR list read of tag %0d carries fn %0d", owner, request.fn);
        errors++;
      end
      if (slot_state[slot_of[owner]] == SLOT_FREE || slot_tag[slot_of[owner]] != owner ||
          (!live[owner] && fresh && cycle > close_cycle[owner] + 4)) begin
        $display("ERROR cycle %0d list read for closed or freed tag %0d", cycle, owner);
        errors++;
      end
      reads_open[owner]++;
    end
  endtask

  // Find whether a new list read belongs to a command open a few cycles ago
  function automatic bit live_owner_of_ar();
    for (int lane = 0; lane < 4; lane++) begin
      longint unsigned qword;
      qword = (walk_hport_ar.addr >> 3) + longint'(lane);
      if (needed_by.exists(qword)) begin
        return live[needed_by[qword]] || cycle <= close_cycle[needed_by[qword]] + 4;
      end
    end
    return 1'b1;
  endfunction

  // Choose the beat to return
  // Reads of different IDs return in any order and interleave, and one ID keeps its order.
  task automatic drive_r();
    int candidates[$];
    int id;
    host_read_t read;
    longint unsigned beat_addr;
    logic [255:0] data;
    hport_walk_r_valid = 1'b0;
    hport_walk_r       = '0;
    if (!timing_mode && pick(100) < r_busy_percent) return;
    for (int i = 0; i < ID_WALK_NUM; i++) begin
      if (host_reads[i].size() != 0 && host_reads[i][0].ready <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return;
    if (timing_mode) begin
      id = candidates[0];
      foreach (candidates[i]) begin
        if (host_reads[candidates[i]][0].ready < host_reads[id][0].ready) id = candidates[i];
      end
    end else begin
      id = candidates[pick(candidates.size())];
    end
    if (last_r_mid && id != last_r_id) cov_interleave++;
    read = host_reads[id][0];
    for (int i = 0; i < ID_WALK_NUM; i++) begin
      if (host_reads[i].size() != 0 && host_reads[i][0].order < read.order) begin
        cov_reorder++;
        break;
      end
    end
    beat_addr = (read.addr >> 5) + longint'(read.sent);
    for (int lane = 0; lane < 4; lane++) begin
      data[lane*64+:64] = read_qword(beat_addr * 4 + longint'(lane));
    end
    hport_walk_r_valid = 1'b1;
    hport_walk_r.id    = HID_W'(ID_WALK_BASE + id);
    hport_walk_r.data  = data;
    hport_walk_r.resp  = poisoned.exists(beat_addr) ? RESP_SLVERR : RESP_OKAY;
    hport_walk_r.last  = read.sent + 1 == read.beats;
    if (first_beats.exists(beat_addr)) begin
      first_pending[first_beats[beat_addr]]--;
      first_beats.delete(beat_addr);
    end
    host_reads[id][0].sent++;
    last_r_id  = id;
    last_r_mid = !hport_walk_r.last;
    if (hport_walk_r.last) begin
      if (read.owner >= 0) reads_open[read.owner]--;
      void'(host_reads[id].pop_front());
    end
  endtask

  // Check the walker's outputs of the last edge
  task automatic check_outputs();
    if (walk_rd_rsp_valid) check_rsp("rd", walk_rd_rsp, expect_rd);
    if (walk_wr_rsp_valid) check_rsp("wr", walk_wr_rsp, expect_wr);

    // Check a release
    if (walk_parse_release_valid) begin
      int slot;
      int tag;
      slot = int'(walk_parse_release_slot);
      tag  = slot_tag[slot];
      if (slot_state[slot] != SLOT_BUSY || released[tag] || disabled[tag]) begin
        $display("ERROR cycle %0d release of slot %0d not waiting", cycle, slot);
        errors++;
      end else begin
        if (first_pending[tag] != 0) begin
          $display("ERROR cycle %0d tag %0d released before its first group arrived", cycle, tag);
          errors++;
        end
        if (walk_parse_release_error != first_failed[tag] || (first_failed[tag] &&
            walk_parse_release_code != (entry_kind[tag] ? ERR_LIST_ENTRY : ERR_LIST_READ))) begin
          $display("ERROR cycle %0d tag %0d release error %0d code %h, want %0d kind %0d", cycle,
                   tag, walk_parse_release_error, walk_parse_release_code, first_failed[tag],
                   entry_kind[tag]);
          errors++;
        end
        if (walk_parse_release_error) cov_release_error++;
        released[tag]      = 1'b1;
        release_cycle[tag] = cycle;
        queue_hand(tag);
      end
    end

    // Check a slot free
    if (walk_parse_slot_free_valid) begin
      int slot;
      int tag;
      slot = int'(walk_parse_slot_free_slot);
      tag  = slot_tag[slot];
      if (slot_state[slot] != SLOT_DRAIN) begin
        $display("ERROR cycle %0d free of slot %0d that is not closed", cycle, slot);
        errors++;
      end
      if (reads_open[tag] != 0) begin
        $display("ERROR cycle %0d slot %0d freed with %0d list reads outstanding", cycle, slot,
                 reads_open[tag]);
        errors++;
      end
      if (disabled[tag] && !released[tag]) registered[tag] = 1'b0;
      slot_state[slot] = SLOT_FREE;
      forget_list(tag);
    end

  endtask

  // Check an error record
  task automatic check_record();
    int tag;
    tag = int'(walk_err_record.tag);
    if (tag < TAGS && kind_open[tag] && !record_seen[tag] && !derr_seen[tag]) begin
      entry_kind[tag] = walk_err_record.code == ERR_LIST_ENTRY;
    end
    if (!walk_err_record.tag_valid || tag >= TAGS || !(record_due[tag] || record_optional[tag]) ||
        record_seen[tag] || !released[tag] ||
        walk_err_record.code != (entry_kind[tag] ? ERR_LIST_ENTRY : ERR_LIST_READ) ||
        int'(walk_err_record.fn) != fn_of[tag]) begin
      $display("ERROR cycle %0d unexpected error record code %h tag %0d", cycle,
               walk_err_record.code, tag);
      errors++;
    end else if (!handed[tag] || hand_cycle[tag] >= cycle) begin
      $display("ERROR cycle %0d error record of tag %0d before its command was handed over", cycle,
               tag);
      errors++;
    end else begin
      record_seen[tag] = 1'b1;
      cov_records++;
      if (hand_cycle[tag] - release_cycle[tag] > LATE_HAND) cov_records_late++;
    end
  endtask

  // Queue a record that the walker handed on for the error port
  // Most records leave within a few cycles, and some wait behind a busy stream.
  task automatic queue_record(input int tag);
    port_record_t record;
    int           roll;
    roll       = pick(100);
    record.tag = tag;
    record.due = cycle + (roll < 60 ? pick(3) : roll < 90 ? 3 + pick(38) : 41 + pick(360));
    if (port_records.size() != 0 && port_records[$].due > record.due) begin
      record.due = port_records[$].due;
    end
    port_records.push_back(record);
  endtask

  // Tell whether a record of the tag has yet to reach the error port
  function automatic bit record_queued(input int tag);
    if (walk_err_valid && int'(walk_err_record.tag) == tag) return 1'b1;
    foreach (port_records[i]) if (port_records[i].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Queue the handover of a released command
  // An I/O command that failed in its first group goes to firmware in the parser's own record,
  // which hands it over at once. Every other command waits for its output, which the back end
  // or firmware can hold for a long time.
  task automatic queue_hand(input int tag);
    hand_t hand;
    int    roll;
    int    delay;
    if (first_failed[tag] && tag < IO_TAGS) begin
      handed[tag]     = 1'b1;
      hand_cycle[tag] = cycle;
      return;
    end
    roll = pick(100);
    if (hand_delay_fixed >= 0) delay = hand_delay_fixed;
    else if (roll < 50) delay = pick(4);
    else if (roll < 85) delay = 4 + pick(37);
    else delay = 41 + pick(360);
    hand.tag = tag;
    hand.due = cycle + delay;
    if (tag < IO_TAGS) cmd_hands.push_back(hand);
    else mbx_hands.push_back(hand);
  endtask

  // Hand the oldest due command over on each output
  task automatic drive_hands();
    parse_walk_cmd_hand_valid = 1'b0;
    parse_walk_mbx_hand_valid = 1'b0;
    if (cmd_hands.size() != 0 && cmd_hands[0].due <= cycle) begin
      hand_t hand;
      hand                      = cmd_hands.pop_front();
      parse_walk_cmd_hand_valid = 1'b1;
      parse_walk_cmd_hand_tag   = TAG_W'(hand.tag);
      note_hand(hand.tag);
    end
    if (mbx_hands.size() != 0 && mbx_hands[0].due <= cycle) begin
      hand_t hand;
      hand                      = mbx_hands.pop_front();
      parse_walk_mbx_hand_valid = 1'b1;
      parse_walk_mbx_hand_tag   = TAG_W'(hand.tag);
      note_hand(hand.tag);
    end
  endtask

  task automatic note_hand(input int tag);
    handed[tag]     = 1'b1;
    hand_cycle[tag] = cycle;
    if (close_early[tag] && close_request < 0) close_request = tag;
  endtask

  // Drop the handovers of a disabled function's commands, which the parser closes instead
  task automatic drop_hands(input int fn);
    for (int i = cmd_hands.size() - 1; i >= 0; i--)
      if (fn_of[cmd_hands[i].tag] == fn && disabled[cmd_hands[i].tag]) cmd_hands.delete(i);
    for (int i = mbx_hands.size() - 1; i >= 0; i--)
      if (fn_of[mbx_hands[i].tag] == fn && disabled[mbx_hands[i].tag]) mbx_hands.delete(i);
  endtask

  // Check a data error report
  task automatic check_derr();
    int tag;
    tag = int'(walk_cpl_derr.tag);
    if (tag < TAGS && kind_open[tag] && !record_seen[tag] && !derr_seen[tag]) begin
      entry_kind[tag] = walk_cpl_derr.kind == DERR_LIST;
    end
    if (tag < TAGS && mark_due[tag] && derr_seen[tag] && record_seen[tag] &&
        walk_cpl_derr.kind == DERR_LIST) begin
      mark_due[tag] = 1'b0;
      cov_marks++;
    end else if (tag >= TAGS || !(record_due[tag] || record_optional[tag]) || derr_seen[tag] ||
        walk_cpl_derr.kind != (entry_kind[tag] ? DERR_LIST : DERR_TRANSFER)) begin
      $display("ERROR cycle %0d unexpected data error kind %0d tag %0d", cycle, walk_cpl_derr.kind,
               tag);
      errors++;
    end else begin
      derr_seen[tag] = 1'b1;
      if (kind_open[tag] && entry_kind[tag]) mark_due[tag] = 1'b0;
    end
  endtask

  // Stop a released list tag as the completion engine does at the claim
  // The close follows a few cycles later, and the list reads must end from the stop.
  task automatic stop_tag(input int tag);
    cpl_walk_stop_valid = 1'b1;
    cpl_walk_stop.tag   = TAG_W'(tag);
    close_cycle[tag]    = cycle;
    stop_cycle_of[tag]  = cycle;
    live[tag]           = 1'b0;
    stop_close_tag      = tag;
    stop_close_due      = cycle + 2 + int'(pick(40));
    cov_stops++;
    if (reads_open[tag] != 0) cov_stop_in_flight++;
  endtask

  // Close a tag as the completion engine does
  task automatic close_tag(input int tag);
    cpl_walk_close_valid = 1'b1;
    cpl_walk_close.tag   = TAG_W'(tag);
    close_sent[tag]      = 1'b1;
    if (live[tag]) close_cycle[tag] = cycle;
    if (is_list[tag] && slot_state[slot_of[tag]] == SLOT_BUSY && slot_tag[slot_of[tag]] == tag) begin
      slot_state[slot_of[tag]] = SLOT_DRAIN;
      if (reads_open[tag] != 0) cov_close_in_flight++;
    end
    live[tag] = 1'b0;
  endtask

  // Start a disable of one function
  task automatic start_disable(input int fn, output bit busy);
    busy = 1'b0;
    fn_disabled = fn;
    disable_started = cycle;
    ctrl_all_fn_state[fn].disabling = 1'b1;
    cov_disables++;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (registered[tag] && live[tag] && fn_of[tag] == fn) begin
        live[tag]        = 1'b0;
        close_cycle[tag] = cycle;
        disabled[tag]    = 1'b1;
        if (is_list[tag]) begin
          record_optional[tag] = record_due[tag];
          record_due[tag]      = 1'b0;
          // A released slot is freed as well, because the parser closes a release that
          // still waits there
          slot_state[slot_of[tag]] = SLOT_DRAIN;
          if (!released[tag]) begin
            busy = 1'b1;
          end
          if (reads_open[tag] != 0) begin
            cov_disable_in_flight++;
            busy = 1'b1;
          end
        end
      end
    end
    drop_hands(fn);
  endtask

  // Take a list read request
  task automatic take_ar();
    host_read_t read;
    int         id;
    int         owner;
    check_ar(walk_hport_ar, !ar_waiting);
    id    = int'(walk_hport_ar.id) - ID_WALK_BASE;
    owner = -1;
    for (int lane = 0; lane < 4; lane++) begin
      if (owner < 0 && needed_by.exists((walk_hport_ar.addr >> 3) + longint'(lane))) begin
        owner = needed_by[(walk_hport_ar.addr>>3)+longint'(lane)];
      end
    end
    read.addr = walk_hport_ar.addr;
    read.beats = int'(walk_hport_ar.len) + 1;
    read.sent = 0;
    read.owner = owner;
    read.order = read_order;
    read_order++;
    read.ready = cycle + (timing_mode ? HOST_LATENCY :
                          host_latency_min + pick(host_latency_max - host_latency_min + 1));
    if (hold_on && (walk_hport_ar.addr >> 9) == hold_block) read.ready += hold_cycles;
    if (id >= 0 && id < ID_WALK_NUM) begin
      host_reads[id].push_back(read);
    end
  endtask

  // Drive one cycle of stimulus and apply its handshakes to the model
  task automatic drive_cycle(input bit stimulus);
    mbo_prp_reg_t entry;
    static int    rd_previous = -1;
    static int    wr_previous = -1;
    static bit    rd_taken = 1'b0;
    static bit    wr_taken = 1'b0;

    @(negedge clk);
    cycle++;
    check_outputs();

    // Drive the host side
    hport_walk_ar_ready = timing_mode || pick(100) >= ar_busy_percent;
    err_walk_ready      = (timing_mode || err_steady || pick(4) != 0) && !err_hold;
    cpl_walk_derr_ready = 1'b1;
    drive_r();

    // Let the error port take the oldest queued record
    err_walk_taken_valid = 1'b0;
    if (port_records.size() != 0 && port_records[0].due <= cycle && !port_hold) begin
      port_record_t record;
      record               = port_records.pop_front();
      err_walk_taken_valid = 1'b1;
      err_walk_taken.tag   = TAG_W'(record.tag);
    end

    // Drive the mover requests
    if (!rd_walk_req_valid || rd_taken) begin
      rd_walk_req_valid = 1'b0;
      if (timed_tag >= 0) begin
        if (cursor_of[timed_tag] != length_of[timed_tag] && cycle >= next_request) begin
          rd_walk_req_valid     = 1'b1;
          rd_walk_req.tag       = TAG_W'(timed_tag);
          rd_walk_req.max_bytes = CHUNK_W'(512);
          next_request          = cycle + request_gap;
        end
      end else if (stimulus && !movers_paused && pick(100) < 85) begin
        int tag;
        tag = pick_tag(1'b0, rd_previous);
        if (tag >= 0) begin
          rd_previous           = tag;
          rd_walk_req_valid     = 1'b1;
          rd_walk_req.tag       = TAG_W'(tag);
          rd_walk_req.max_bytes = CHUNK_W'(request_max());
        end
      end
    end
    if (!wr_walk_req_valid || wr_taken) begin
      wr_walk_req_valid = 1'b0;
      if (stimulus && !movers_paused && pick(100) < 85) begin
        int tag;
        tag = pick_tag(1'b1, wr_previous);
        if (tag >= 0) begin
          wr_previous           = tag;
          wr_walk_req_valid     = 1'b1;
          wr_walk_req.tag       = TAG_W'(tag);
          wr_walk_req.max_bytes = CHUNK_W'(request_max());
        end
      end
    end

    // Close finished commands and early closes
    // A close is held until the walker takes it, because the walker waits for the list reads of
    // the tag to return.
    if (close_taken && is_list[cpl_walk_close.tag] && reads_open[cpl_walk_close.tag] != 0) begin
      $display("ERROR cycle %0d close of tag %0d taken with %0d list reads open", cycle,
               cpl_walk_close.tag, reads_open[cpl_walk_close.tag]);
      errors++;
    end
    if (close_taken && is_list[cpl_walk_close.tag] && ((record_due[cpl_walk_close.tag] &&
        !derr_seen[cpl_walk_close.tag]) || mark_due[cpl_walk_close.tag])) begin
      $display("ERROR cycle %0d close of tag %0d taken ahead of its data error", cycle,
               cpl_walk_close.tag);
      errors++;
    end
    if (close_taken && record_queued(int'(cpl_walk_close.tag))) begin
      $display("ERROR cycle %0d close of tag %0d taken before the error port took its record",
               cycle, cpl_walk_close.tag);
      errors++;
    end
    if (!cpl_walk_close_valid || close_taken) begin
      cpl_walk_close_valid = 1'b0;
    end
    cpl_walk_stop_valid = 1'b0;
    if (cpl_walk_close_valid) begin
      cov_close_held++;
      if (record_queued(int'(cpl_walk_close.tag))) cov_close_behind_port++;
    end else if (close_request >= 0) begin
      close_tag(close_request);
      close_request = -1;
    end else if (stop_close_tag >= 0 && cycle >= stop_close_due) begin
      close_tag(stop_close_tag);
      stop_close_tag = -1;
    end else if (stimulus && pick(100) < 20) begin
      int tag;
      tag = tag_pool[pick(TAG_POOL)];
      if (is_list[tag] && !to_wr[tag] && live[tag] && stop_close_tag < 0 && registered[tag] &&
          !close_sent[tag] && released[tag] && handed[tag] && !record_due[tag] && !disabled[tag] &&
          !first_failed[tag] &&
          !(rd_walk_req_valid && rd_walk_req.tag == TAG_W'(tag)) &&
          !(wr_walk_req_valid && wr_walk_req.tag == TAG_W'(tag)) && pick(
              4
          ) == 0) begin
        stop_tag(tag);
      end else if (registered[tag] && !close_sent[tag] && released[tag] &&
          (handed[tag] || disabled[tag]) && pending_rsp[tag] == 0 &&
          !(rd_walk_req_valid && rd_walk_req.tag == TAG_W'(tag)) &&
          !(wr_walk_req_valid && wr_walk_req.tag == TAG_W'(tag)) &&
          (first_failed[tag] || close_early[tag] || (disabled[tag] &&
          !ctrl_all_fn_state[fn_of[tag]].disabling && cycle > enable_cycle[fn_of[tag]] + 3000) ||
          (transfer_done(
              tag
          ) && (!record_due[tag] || (record_seen[tag] && derr_seen[tag]))))) begin
        close_tag(tag);
      end
    end

    drive_hands();

    // Register a new command
    // A tag that a mover asks for in this cycle is left for later, because the walker answers
    // that request from the tag's state before the registration.
    parse_walk_reg_valid = 1'b0;
    if (register_pending) begin
      parse_walk_reg_valid = 1'b1;
      parse_walk_reg       = register_entry;
      register_pending     = 1'b0;
    end else if (stimulus && !draining && pick(100) < 4) begin
      int tag;
      int slot;
      bit list;
      tag  = tag_pool[pick(TAG_POOL)];
      list = pick(100) < 80;
      slot = -1;
      for (int s = 0; s < NUM_LIST_SLOTS; s++) begin
        if (slot < 0 && slot_state[s] == SLOT_FREE) slot = s;
      end
      if ((!registered[tag] || (close_sent[tag] && pending_rsp[tag] == 0 &&
          !(is_list[tag] && slot_state[slot_of[tag]] != SLOT_FREE &&
          slot_tag[slot_of[tag]] == tag))) &&
          !(cpl_walk_close_valid && cpl_walk_close.tag == TAG_W'(tag)) &&
          !(rd_walk_req_valid && rd_walk_req.tag == TAG_W'(tag)) &&
          !(wr_walk_req_valid && wr_walk_req.tag == TAG_W'(tag)) && (!list || slot >= 0)) begin
        new_command(tag, slot, list, entry);
        if (list) begin
          slot_state[slot] = SLOT_BUSY;
          slot_tag[slot]   = tag;
        end
        parse_walk_reg_valid = 1'b1;
        parse_walk_reg       = entry;
      end
    end

    // Apply the handshakes of the coming edge
    #1;
    rd_taken = rd_walk_req_valid && walk_rd_req_ready;
    wr_taken = wr_walk_req_valid && walk_wr_req_ready;
    if (walk_hport_ar_valid && hport_walk_ar_ready) take_ar();
    if (walk_hport_ar_valid && !ar_waiting && !live_owner_of_ar()) begin
      $display("ERROR cycle %0d list read issued for a closed tag", cycle);
      errors++;
    end
    ar_waiting = walk_hport_ar_valid && !hport_walk_ar_ready;
    if (walk_err_valid && err_walk_ready) begin
      check_record();
      queue_record(int'(walk_err_record.tag));
    end
    if (walk_cpl_derr_valid && cpl_walk_derr_ready) check_derr();
    if (rd_taken) begin
      expect_t item;
      item.rsp   = model_chunk(int'(rd_walk_req.tag), int'(rd_walk_req.max_bytes));
      item.cycle = cycle;
      item.page  = model_page;
      item.timed = timing_mode;
      pending_rsp[rd_walk_req.tag]++;
      expect_rd.push_back(item);
    end
    if (wr_taken) begin
      expect_t item;
      item.rsp   = model_chunk(int'(wr_walk_req.tag), int'(wr_walk_req.max_bytes));
      item.cycle = cycle;
      item.page  = model_page;
      item.timed = timing_mode;
      pending_rsp[wr_walk_req.tag]++;
      expect_wr.push_back(item);
    end
  endtask

  // Open a directed list command on slot 0
  // The command waits until its tag is free, and its first page starts at the given offset.
  task automatic open_directed(input int tag, input int fn, input int mps, input int length,
                               input longint unsigned offset);
    longint unsigned page;
    int              pages;
    page = 64'd4096 << mps;
    while ((registered[tag] && !(close_sent[tag] && slot_state[slot_of[tag]] == SLOT_FREE)) ||
           (cpl_walk_close_valid && cpl_walk_close.tag == TAG_W'(tag))) begin
      drive_cycle(1'b0);
    end
    registered[tag]      = 1'b1;
    live[tag]            = 1'b1;
    stop_cycle_of[tag]   = -1;
    is_list[tag]         = 1'b1;
    to_wr[tag]           = 1'b0;
    released[tag]        = 1'b0;
    handed[tag]          = 1'b0;
    close_early[tag]     = 1'b0;
    close_sent[tag]      = 1'b0;
    disabled[tag]        = 1'b0;
    record_optional[tag] = 1'b0;
    mark_due[tag]        = 1'b0;
    kind_open[tag]       = 1'b0;
    slot_of[tag]         = 0;
    fn_of[tag]           = fn;
    mps_of[tag]          = mps;
    length_of[tag]       = length;
    cursor_of[tag]       = 0;
    pending_rsp[tag]     = 0;
    reads_open[tag]      = 0;
    prp1_of[tag]         = random_page(page) | offset;
    pages                = int'((longint'(length) + offset + page - 1) / page);
    pages_of[tag].delete();
    owned_qwords[tag].delete();
    for (int i = 1; i < pages; i++) pages_of[tag].push_back(random_page(page));
  endtask

  // Offer the registration of a directed command at the next cycle
  task automatic register_directed(input int tag, input int slot = 0);
    slot_of[tag]             = slot;
    slot_state[slot]         = SLOT_BUSY;
    slot_tag[slot]           = tag;
    register_entry           = '0;
    register_entry.tag       = TAG_W'(tag);
    register_entry.fn        = FN_W'(fn_of[tag]);
    register_entry.prp1      = prp1_of[tag];
    register_entry.prp2      = prp2_of[tag];
    register_entry.length    = LEN_W'(length_of[tag]);
    register_entry.mps       = MPS_W'(mps_of[tag]);
    register_entry.list      = 1'b1;
    register_entry.list_slot = LIST_SLOT_W'(slot);
    register_pending         = 1'b1;
  endtask

  // Request chunks of a tag every few cycles until its data is answered
  task automatic consume_transfer(input int tag, input int gap);
    request_gap  = gap;
    next_request = 0;
    timed_tag    = tag;
    while (cursor_of[tag] != length_of[tag] || pending_rsp[tag] != 0) drive_cycle(1'b0);
    timed_tag = -1;
  endtask

  // Run one long transfer with a steady consumer
  task automatic timed_transfer(input int mps, input int first_slot, input int length,
                                input int gap);
    int tag;
    tag = tag_pool[0];
    open_directed(tag, 1, mps, length, 64'h40);
    record_due[tag] = 1'b0;
    build_list(tag, first_slot, ERR_MODE_NONE);
    register_directed(tag);

    // Consume one chunk every few cycles once released
    while (!released[tag]) drive_cycle(1'b0);
    consume_transfer(tag, gap);
    close_request = tag;
    drive_cycle(1'b0);
    $display(
        "tb_mbo_prp_walk_list: timed %0d KiB pages, first slot %0d, %0d bytes, %0d requests waited so far",
        4 << mps, first_slot, length, wait_requests);
  endtask

  // Fail a list whose error is known long before the command is handed over
  // The list starts at slot 256 of a 4 KiB list page, so its chain pointer sits in slot 511 and
  // is read on its own right after the first group. The fault is a read error on the 512 bytes
  // that end at the chain slot, or a chain pointer with bits 2:0 of 4. The handover is held
  // back, and the error record must still follow it.
  task automatic late_hand_case(input string name, input bit bad_pointer);
    longint unsigned chain_qword;
    int              tag;
    int              length;
    int              waited;
    $display("tb_mbo_prp_walk_list: late handover, %s", name);
    tag    = tag_pool[1];
    length = 384 * 4096;
    open_directed(tag, 2, 0, length, 0);
    record_seen[tag] = 1'b0;
    derr_seen[tag]   = 1'b0;
    directed_mode    = 1'b1;
    build_list(tag, 256, ERR_MODE_NONE);
    directed_mode = 1'b0;

    // Break the chain slot or the group that ends with it
    chain_qword = (prp2_of[tag] >> 3) | 64'h1FF;
    if (bad_pointer) begin
      memory[chain_qword] = memory[chain_qword] | 64'h4;
      error_index[tag]    = 255;
    end else begin
      for (int b = 0; b < 16; b++) poisoned[((chain_qword >> 6) << 4) + longint'(b)] = 1'b1;
      error_index[tag] = 192;
    end
    entry_kind[tag]   = bad_pointer;
    first_failed[tag] = 1'b0;
    record_due[tag]   = 1'b1;
    register_directed(tag);

    // Hold the handover while the failed read or bad pointer has long returned
    host_latency_min = 20;
    host_latency_max = 60;
    hand_delay_fixed = HAND_HOLD;
    while (!released[tag]) drive_cycle(1'b0);
    hand_delay_fixed = -1;
    while (!handed[tag]) drive_cycle(1'b0);

    // Read the whole transfer, pages from the failed entry on answer with an error
    consume_transfer(tag, 2);
    waited = 0;
    while ((!record_seen[tag] || !derr_seen[tag]) && waited < 1000) begin
      drive_cycle(1'b0);
      waited++;
    end
    if (!record_seen[tag] || !derr_seen[tag]) begin
      $display("ERROR %s: tag %0d record %0d data error %0d after the handover", name, tag,
               record_seen[tag], derr_seen[tag]);
      errors++;
    end
    close_request = tag;
    while (slot_state[0] != SLOT_FREE) drive_cycle(1'b0);
    host_latency_min = 20;
    host_latency_max = 900;
    $display("tb_mbo_prp_walk_list: %s, released at cycle %0d, handed over at %0d, record seen %0d",
             name, release_cycle[tag], hand_cycle[tag], record_seen[tag]);
  endtask

  // Register a list whose chain line fails and whose entry 150 is not page aligned
  // The group of entry 150 is held the given number of cycles, so the read error is reported
  // before the bad entry is seen.
  task automatic open_order_list(input int tag, input int slot, input int hold);
    longint unsigned chain_qword;
    longint unsigned entry_qword;
    open_directed(tag, 2, 0, 384 * 4096, 0);
    record_seen[tag] = 1'b0;
    derr_seen[tag]   = 1'b0;
    directed_mode    = 1'b1;
    build_list(tag, 256, ERR_MODE_NONE);
    directed_mode = 1'b0;

    // Fail the chain line and misalign entry 150
    chain_qword = (prp2_of[tag] >> 3) | 64'h1FF;
    entry_qword = (prp2_of[tag] >> 3) + 150;
    poisoned[chain_qword>>2] = 1'b1;
    memory[entry_qword] = memory[entry_qword] | 64'h200;
    hold_block = entry_qword >> 6;
    hold_cycles = hold;
    hold_on = 1'b1;
    error_index[tag] = 150;
    entry_kind[tag] = 1'b0;
    first_failed[tag] = 1'b0;
    record_due[tag] = 1'b1;
    mark_due[tag] = 1'b1;
    register_directed(tag, slot);
  endtask

  // Mark a tag again for a bad entry found after its read error was reported
  // The list starts at slot 256 of a 4 KiB list page. The chain line fails and returns first,
  // and entry 150 is not page aligned in a group held for 5,000 cycles. The record stays a
  // read error, the data stops at entry 150, and a second data error of the list kind follows.
  task automatic error_order_case();
    int tag;
    int waited;
    $display("tb_mbo_prp_walk_list: read error reported before an earlier bad entry");
    tag = tag_pool[1];
    open_order_list(tag, 0, 5000);

    // Read the whole transfer and wait for the mark
    while (!released[tag]) drive_cycle(1'b0);
    while (!handed[tag]) drive_cycle(1'b0);
    consume_transfer(tag, 2);
    hold_on = 1'b0;
    waited  = 0;
    while ((!record_seen[tag] || !derr_seen[tag] || mark_due[tag]) && waited < 1000) begin
      drive_cycle(1'b0);
      waited++;
    end
    if (!record_seen[tag] || !derr_seen[tag] || mark_due[tag]) begin
      $display("ERROR error order: tag %0d record %0d data error %0d list mark due %0d", tag,
               record_seen[tag], derr_seen[tag], mark_due[tag]);
      errors++;
    end
    close_request = tag;
    while (slot_state[0] != SLOT_FREE) drive_cycle(1'b0);
    $display("tb_mbo_prp_walk_list: error order, record seen %0d, list marks %0d",
             record_seen[tag], cov_marks);
  endtask

  // Find an I/O tag that the random traffic never used
  function automatic int spare_tag();
    for (int t = 0; t < NUM_IO_TAGS; t++) begin
      bit used;
      used = registered[t];
      foreach (tag_pool[i]) if (tag_pool[i] == t) used = 1'b1;
      if (!used) return t;
    end
    return -1;
  endfunction

  // Register a list whose read fails on the line that ends at the chain slot
  task automatic open_failed_list(input int tag, input int slot);
    longint unsigned chain_qword;
    open_directed(tag, 2, 0, 384 * 4096, 0);
    record_seen[tag] = 1'b0;
    derr_seen[tag]   = 1'b0;
    directed_mode    = 1'b1;
    build_list(tag, 256, ERR_MODE_NONE);
    directed_mode = 1'b0;
    chain_qword   = (prp2_of[tag] >> 3) | 64'h1FF;
    for (int b = 0; b < 16; b++) poisoned[((chain_qword >> 6) << 4) + longint'(b)] = 1'b1;
    error_index[tag]  = 192;
    entry_kind[tag]   = 1'b0;
    first_failed[tag] = 1'b0;
    record_due[tag]   = 1'b1;
    register_directed(tag, slot);
  endtask

  // End a failed list command while its report waits behind a held error stream
  // The first command's record holds the walker's error output, so the second command's report
  // is still due when its stop or close arrives. The close must wait for the data error, and
  // both records must follow once the stream moves again.
  task automatic held_report_case(input string name, input bit use_stop);
    int held_tag;
    int tag;
    int waited;
    $display("tb_mbo_prp_walk_list: report held behind the error stream, %s", name);
    held_tag         = tag_pool[1];
    tag              = spare_tag();
    host_latency_min = 20;
    host_latency_max = 60;
    err_hold         = 1'b1;

    // Fail the first list and leave its record on the held stream
    open_failed_list(held_tag, 0);
    while (!handed[held_tag]) drive_cycle(1'b0);
    consume_transfer(held_tag, 2);
    waited = 0;
    while (!derr_seen[held_tag] && waited < 1000) begin
      drive_cycle(1'b0);
      waited++;
    end
    if (!derr_seen[held_tag] || !walk_err_valid) begin
      $display("ERROR %s: tag %0d data error %0d, record waiting %0d", name, held_tag,
               derr_seen[held_tag], walk_err_valid);
      errors++;
    end

    // Fail the second list, whose report waits behind the first record
    open_failed_list(tag, 1);
    while (!handed[tag]) drive_cycle(1'b0);
    consume_transfer(tag, 2);
    repeat (20) drive_cycle(1'b0);
    if (record_seen[tag] || derr_seen[tag]) begin
      $display("ERROR %s: tag %0d reported while the error stream was held", name, tag);
      errors++;
    end

    // End the second command and keep the stream held
    if (use_stop) stop_tag(tag);
    else close_request = tag;
    repeat (300) drive_cycle(1'b0);

    // Release the stream and wait for both reports and the free
    err_hold = 1'b0;
    waited   = 0;
    while ((!record_seen[held_tag] || !record_seen[tag] || !derr_seen[tag] ||
            slot_state[1] != SLOT_FREE) && waited < 2000) begin
      drive_cycle(1'b0);
      waited++;
    end
    if (!record_seen[held_tag] || !record_seen[tag] || !derr_seen[tag] ||
        slot_state[1] != SLOT_FREE) begin
      $display("ERROR %s: tag %0d record %0d, tag %0d record %0d data error %0d slot state %0d",
               name, held_tag, record_seen[held_tag], tag, record_seen[tag], derr_seen[tag],
               slot_state[1]);
      errors++;
    end
    close_request = held_tag;
    waited = 0;
    while (slot_state[0] != SLOT_FREE && waited < 2000) begin
      drive_cycle(1'b0);
      waited++;
    end
    host_latency_min = 20;
    host_latency_max = 900;
    $display("tb_mbo_prp_walk_list: %s, records of tags %0d and %0d seen %0d and %0d", name,
             held_tag, tag, record_seen[held_tag], record_seen[tag]);
  endtask

  // End a failed list command while the error port still holds its record
  // The walker has handed the record on, so only the port can tell that firmware has it. A stop
  // ahead of the close is the path of an H2D command, and a plain close that of a D2H command.
  task automatic port_held_case(input string name, input bit use_stop);
    int tag;
    int waited;
    int held;
    $display("tb_mbo_prp_walk_list: record held at the error port, %s", name);
    tag              = tag_pool[1];
    host_latency_min = 20;
    host_latency_max = 60;
    port_hold        = 1'b1;

    // Fail the list and let its record leave the walker
    open_failed_list(tag, 0);
    while (!handed[tag]) drive_cycle(1'b0);
    consume_transfer(tag, 2);
    waited = 0;
    while ((!record_seen[tag] || !derr_seen[tag]) && waited < 1000) begin
      drive_cycle(1'b0);
      waited++;
    end
    if (!record_seen[tag] || !derr_seen[tag] || walk_err_valid) begin
      $display("ERROR %s: tag %0d record %0d data error %0d, walker output busy %0d", name, tag,
               record_seen[tag], derr_seen[tag], walk_err_valid);
      errors++;
    end

    // End the command and check that its close waits for the port
    if (use_stop) stop_tag(tag);
    else close_request = tag;
    repeat (300) drive_cycle(1'b0);
    if (!cpl_walk_close_valid || cpl_walk_close.tag != TAG_W'(tag) ||
        slot_state[0] != SLOT_DRAIN) begin
      $display("ERROR %s: close of tag %0d not held while the error port held its record", name,
               tag);
      errors++;
    end

    // Let the port take the record and wait for the free
    port_hold = 1'b0;
    held      = 0;
    while (cpl_walk_close_valid && held < 2000) begin
      drive_cycle(1'b0);
      held++;
    end
    waited = 0;
    while (slot_state[0] != SLOT_FREE && waited < 2000) begin
      drive_cycle(1'b0);
      waited++;
    end
    if (slot_state[0] != SLOT_FREE || port_records.size() != 0) begin
      $display("ERROR %s: slot state %0d, %0d records queued at the port", name, slot_state[0],
               port_records.size());
      errors++;
    end
    host_latency_min = 20;
    host_latency_max = 900;
    $display("tb_mbo_prp_walk_list: %s, close taken %0d cycles after the port let go", name, held);
  endtask

  // Let the host return the reads of the held block
  task automatic release_held_reads();
    for (int id = 0; id < ID_WALK_NUM; id++) begin
      foreach (host_reads[id][i]) begin
        if ((host_reads[id][i].addr >> 9) == hold_block) host_reads[id][i].ready = cycle;
      end
    end
    hold_on = 1'b0;
  endtask

  // Start a read error report near the return of an earlier bad entry
  // The second command's chain line fails, and its report waits behind the first command's
  // record. Entry 150 is not page aligned in a group the host holds. The group is let go and the
  // stream freed the given number of cycles later, so across the offsets the bad entry reaches
  // the slot before, during and after the report's start. Either kind can come first, the record
  // and the first data error must agree, and a read error report must be followed by a list mark.
  task automatic mark_race_case(input int offset);
    int              held_tag;
    int              tag;
    int              waited;
    held_tag         = tag_pool[1];
    tag              = spare_tag();
    host_latency_min = 20;
    host_latency_max = 60;
    r_busy_percent   = 0;
    err_steady       = 1'b1;
    err_hold         = 1'b1;

    // Leave the first command's record on the held stream
    open_failed_list(held_tag, 0);
    waited = 0;
    while (!derr_seen[held_tag] && waited < 2000) begin
      drive_cycle(1'b0);
      waited++;
    end

    // Fail the second list at its chain line and hold the group of entry 150
    open_order_list(tag, 1, 1000000);
    kind_open[tag] = 1'b1;
    while (!handed[tag]) drive_cycle(1'b0);
    repeat (300) drive_cycle(1'b0);

    // Let the group return, then free the stream
    release_held_reads();
    repeat (offset) drive_cycle(1'b0);
    err_hold = 1'b0;

    // Read the transfer and wait for the records and the list mark
    consume_transfer(tag, 2);
    waited = 0;
    while ((!record_seen[held_tag] || !record_seen[tag] || !derr_seen[tag] || mark_due[tag]) &&
           waited < 2000) begin
      drive_cycle(1'b0);
      waited++;
    end
    if (!record_seen[held_tag] || !record_seen[tag] || !derr_seen[tag] || mark_due[tag]) begin
      $display("ERROR mark race at %0d: tag %0d record %0d, tag %0d record %0d data error %0d mark due %0d",
               offset, held_tag, record_seen[held_tag], tag, record_seen[tag], derr_seen[tag],
               mark_due[tag]);
      errors++;
    end
    $display("tb_mbo_prp_walk_list: mark race at %0d cycles, first report of the %s kind", offset,
             entry_kind[tag] ? "list" : "transfer");

    // Close both commands
    close_request = tag;
    waited = 0;
    while (slot_state[1] != SLOT_FREE && waited < 2000) begin
      drive_cycle(1'b0);
      waited++;
    end
    close_request = held_tag;
    waited = 0;
    while (slot_state[0] != SLOT_FREE && waited < 2000) begin
      drive_cycle(1'b0);
      waited++;
    end
    kind_open[tag]   = 1'b0;
    err_steady       = 1'b0;
    r_busy_percent   = 20;
    host_latency_min = 20;
    host_latency_max = 900;
  endtask

  // Measure the consumer wait around a short list group
  // The wait is the longest answer time of the transfer less its shortest, so the fixed
  // pipeline delay cancels. The group sizes come from the bench's own list layout.
  task automatic short_group_phase(input string name, input int mps, input int first_slot,
                                   input int chain_slot, input int first_entries,
                                   input int next_entries);
    int consumer_wait;
    $display("tb_mbo_prp_walk_list: short group phase, %s", name);
    timed_chain_slot     = chain_slot;
    transfer_latency_min = 1 << 30;
    transfer_latency_max = 0;
    timed_transfer(mps, first_slot, 2097152 - 64, 3);
    timed_chain_slot = -1;
    consumer_wait = transfer_latency_max - transfer_latency_min;
    $display(
        "tb_mbo_prp_walk_list: %s, first group %0d entries, after the chain %0d, consumer waited up to %0d cycles",
        name, model_first_entries, model_next_entries, consumer_wait);
    if (model_first_entries != first_entries || model_next_entries != next_entries) begin
      $display("ERROR %s: list groups of %0d and %0d entries, want %0d and %0d", name,
               model_first_entries, model_next_entries, first_entries, next_entries);
      errors++;
    end
    if (consumer_wait > SHORT_WAIT_LIMIT) begin
      $display("ERROR %s: consumer waited %0d cycles on a list read, limit %0d", name,
               consumer_wait, SHORT_WAIT_LIMIT);
      errors++;
    end
  endtask

  initial begin
    int next_disable;
    bit busy;

    seed_bench();

    for (int i = 0; i < TAG_POOL; i++) begin
      tag_pool[i] = (i < TAG_POOL - 8) ? pick(NUM_IO_TAGS) :
          ADMIN_TAG_BASE + pick(TAGS - IO_TAGS);
    end
    for (int s = 0; s < NUM_LIST_SLOTS; s++) begin
      slot_state[s] = SLOT_FREE;
      slot_tag[s]   = 0;
    end
    list_next            = 64'h0000_7100_0000_0000;
    host_latency_min     = 20;
    host_latency_max     = 900;
    r_busy_percent       = 20;
    ar_busy_percent      = 25;
    timing_mode          = 1'b0;
    movers_paused        = 1'b0;
    fn_disabled          = -1;
    draining             = 1'b0;
    read_order           = 0;
    timed_tag            = -1;
    timed_chain_slot     = -1;
    ar_waiting           = 1'b0;
    close_request        = -1;
    register_pending     = 1'b0;
    hand_delay_fixed     = -1;
    directed_mode        = 1'b0;
    hold_on              = 1'b0;
    err_hold             = 1'b0;
    err_steady           = 1'b0;
    port_hold            = 1'b0;
    stop_close_tag       = -1;
    reset_walker();
    repeat (3) @(posedge clk);

    // Run random traffic with disables
    $display("tb_mbo_prp_walk_list: random traffic for %0d cycles", RANDOM_CYCLES);
    next_disable = 8000;
    while (cycle < RANDOM_CYCLES) begin
      drive_cycle(1'b1);
      if (cycle >= next_disable && fn_disabled < 0 && !movers_paused) begin
        movers_paused = 1'b1;
      end
      if (movers_paused && fn_disabled < 0 && !rd_walk_req_valid && !wr_walk_req_valid &&
          expect_rd.size() == 0 && expect_wr.size() == 0) begin
        int fn;
        fn = pick(FUNCS);
        for (int s = 0; s < NUM_LIST_SLOTS; s++) begin
          if (slot_state[s] == SLOT_BUSY && !released[slot_tag[s]]) fn = fn_of[slot_tag[s]];
        end
        start_disable(fn, busy);
        drive_cycle(1'b0);
        if (busy && walk_ctrl_fn_idle[fn]) begin
          $display("ERROR cycle %0d fn %0d idle at its disable with list work pending", cycle, fn);
          errors++;
        end
        repeat (3) drive_cycle(1'b0);
        movers_paused = 1'b0;
      end
      if (fn_disabled >= 0 && walk_ctrl_fn_idle[fn_disabled] && cycle > disable_started + 20) begin
        for (int s = 0; s < NUM_LIST_SLOTS; s++) begin
          if (slot_state[s] == SLOT_DRAIN && fn_of[slot_tag[s]] == fn_disabled &&
              !released[slot_tag[s]]) begin
            $display("ERROR cycle %0d fn %0d idle while slot %0d waits to be freed", cycle,
                     fn_disabled, s);
            errors++;
          end
        end
        ctrl_all_fn_state[fn_disabled].disabling = 1'b0;
        enable_cycle[fn_disabled] = cycle;
        fn_disabled = -1;
        next_disable = cycle + 6000 + pick(8000);
      end else if (fn_disabled >= 0 && cycle > disable_started + IDLE_TIMEOUT) begin
        $display("ERROR fn %0d never became idle after its disable", fn_disabled);
        errors++;
        ctrl_all_fn_state[fn_disabled].disabling = 1'b0;
        fn_disabled = -1;
        next_disable = cycle + 6000;
      end
      if (cycle % 20000 == 0) begin
        $display("tb_mbo_prp_walk_list: cycle %0d, %0d responses checked, %0d errors", cycle,
                 checked, errors);
      end
    end

    // Drain the random phase
    $display("tb_mbo_prp_walk_list: draining");
    if (fn_disabled >= 0) begin
      while (!walk_ctrl_fn_idle[fn_disabled] && cycle < RANDOM_CYCLES + IDLE_TIMEOUT) begin
        drive_cycle(1'b0);
      end
      ctrl_all_fn_state[fn_disabled].disabling = 1'b0;
      fn_disabled = -1;
    end
    draining = 1'b1;
    for (int round = 0; round < 200000; round++) begin
      bit open;
      drive_cycle(1'b1);
      open = 1'b0;
      for (int s = 0; s < NUM_LIST_SLOTS; s++) if (slot_state[s] != SLOT_FREE) open = 1'b1;
      if (!open && expect_rd.size() == 0 && expect_wr.size() == 0) break;
    end
    draining = 1'b0;
    for (int s = 0; s < NUM_LIST_SLOTS; s++) begin
      if (slot_state[s] != SLOT_FREE) begin
        $display("ERROR slot %0d (tag %0d) never freed, state %0d released %0d", s, slot_tag[s],
                 slot_state[s], released[slot_tag[s]]);
        errors++;
      end
    end
    for (int tag = 0; tag < TAGS; tag++) begin
      if (record_due[tag] && close_sent[tag] && (!record_seen[tag] || !derr_seen[tag])) begin
        $display("ERROR tag %0d closed without its error record", tag);
        errors++;
      end
    end

    // Report list errors only after a late handover
    late_hand_case("read error on the group ending at the chain slot", 1'b0);
    late_hand_case("chain pointer with bits 2:0 of 4", 1'b1);

    // Mark a bad entry that returns after the report
    error_order_case();
    order_marks = cov_marks;

    // Keep a list report that waits on the error stream past the end of its command
    held_report_case("closed", 1'b0);
    held_report_case("stopped at the claim", 1'b1);

    // Keep the close of a tag whose record waits at the error port
    port_held_case("closed", 1'b0);
    port_held_case("stopped at the claim", 1'b1);

    // Land a bad entry on the start of a read error report
    $display("tb_mbo_prp_walk_list: bad entry returning around a held read error report");
    for (int offset = 0; offset < 16; offset++) mark_race_case(offset);
    race_marks = cov_marks - order_marks;
    $display("tb_mbo_prp_walk_list: list marks after a read error report %0d", race_marks);

    // Measure list waits with a steady consumer
    $display("tb_mbo_prp_walk_list: steady consumer at %0d cycles host latency", HOST_LATENCY);
    timing_mode = 1'b1;
    repeat (20) drive_cycle(1'b0);
    wait_requests = 0;
    wait_cycles   = 0;
    timed_transfer(0, 0, 2097152 - 64, 3);
    timed_transfer(0, 63, 2097152 - 64, 3);
    timed_transfer(0, 300, 2097152 - 64, 3);
    timed_transfer(0, 448, 1048576, 2);
    timed_transfer(1, 127, 2097152 - 64, 3);
    timed_transfer(2, 5, 1572864, 3);
    timed_transfer(4, 17, 2097152 - 64, 2);

    // Run short groups at 800 ns host latency
    short_group_phase("chain to slot 63", 0, 300, 63, 20, 1);
    short_group_phase("chain to slot 447 on every page", 0, 447, 447, 1, 1);
    short_group_phase("chain to slot 127 at 8 KiB pages", 1, 1000, 127, 23, 1);
    short_group_phase("chain-only first group", 0, 511, -1, 0, 64);
    short_group_phase("chain-only first group, chain to slot 63", 0, 511, 63, 0, 1);
    short_group_phase("one-entry first group before the chain", 0, 510, 63, 1, 1);
    repeat (40) drive_cycle(1'b0);
    $display(
        "tb_mbo_prp_walk_list: %0d timed requests, longest %0d cycles, %0d waited on a list entry (%0d cycles)",
        timed_requests, latency_max, wait_requests, wait_cycles);
    if (wait_requests != 0 || timed_requests < 20000) begin
      $display("ERROR chunk requests waited on list entries in steady state");
      errors++;
    end

    check_answered(expect_rd.size(), expect_wr.size());

    $display(
        "tb_mbo_prp_walk_list: %0d responses, %0d list commands, %0d chained, %0d of three list pages",
        checked, cov_lists, cov_chained, cov_three_pages);
    $display("tb_mbo_prp_walk_list: pages 4K %0d 8K %0d 16K %0d 32K %0d 64K %0d", cov_page_size[0],
             cov_page_size[1], cov_page_size[2], cov_page_size[3], cov_page_size[4]);
    $display(
        "tb_mbo_prp_walk_list: chain offsets %0d, one-entry first groups %0d, last slot data %0d",
        cov_chain_offset, cov_one_entry_group, cov_last_slot_data);
    $display(
        "tb_mbo_prp_walk_list: errors entry %0d chain %0d read first %0d later %0d chain slot %0d",
        cov_err[1], cov_err[2], cov_err[3], cov_err[4], cov_err[5]);
    $display("tb_mbo_prp_walk_list: release errors %0d, records %0d, error chunks %0d",
             cov_release_error, cov_records, cov_error_chunks);
    $display("tb_mbo_prp_walk_list: records after a handover held over %0d cycles %0d", LATE_HAND,
             cov_records_late);
    $display("tb_mbo_prp_walk_list: disables %0d, with reads in flight %0d, closes in flight %0d",
             cov_disables, cov_disable_in_flight, cov_close_in_flight);
    $display("tb_mbo_prp_walk_list: cycles a close was held %0d, behind a record at the port %0d",
             cov_close_held, cov_close_behind_port);
    $display("tb_mbo_prp_walk_list: stops %0d, with list reads in flight %0d, chunks refused %0d",
             cov_stops, cov_stop_in_flight, cov_stop_refused);
    $display("tb_mbo_prp_walk_list: closed answers after a disable %0d, after the enable %0d",
             cov_closed_after_disable, cov_closed_after_enable);
    $display("tb_mbo_prp_walk_list: beats passing older reads %0d, interleaved beats %0d",
             cov_reorder, cov_interleave);

    // Require the interesting cases and end the run
    finish_bench(checked < 100000 || cov_chained < 20 || cov_three_pages < 1 ||
                 cov_chain_offset < 5 || cov_one_entry_group < 10 || cov_last_slot_data < 5 ||
                 cov_err[1] < 5 || cov_err[2] < 3 || cov_err[3] < 5 || cov_err[4] < 5 ||
                 cov_err[5] < 2 || cov_release_error < 5 || cov_records < 5 ||
                 cov_records_late < 3 || cov_disables < 10 || cov_disable_in_flight < 3 ||
                 cov_close_in_flight < 5 || cov_closed_after_disable < 10 || cov_interleave < 40 ||
                 cov_closed_after_enable < 10 || cov_stops < 20 || cov_stop_refused < 5 ||
                 cov_reorder < 100 || cov_page_size[4] < 10 || order_marks != 1 ||
                 race_marks < 1 || cov_close_behind_port < 500);
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
