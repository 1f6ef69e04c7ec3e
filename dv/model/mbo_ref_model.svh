// Queue and PRP reference model

// One list error of a command and the list read that revealed it
class mbo_ref_list_fault;
  int unsigned slot;
  bit [7:0] code;
  int unsigned fail_at;
  longint unsigned lo;
  longint unsigned hi;
  bit seen;
  bit done;
  bit [63:0] first_cycle;
  bit [63:0] last_cycle;
endclass

class mbo_ref_cmd;
  int fn;
  int sqid;
  int cqid;
  bit admin;
  int unsigned index;
  int unsigned slot;
  bit [15:0] cid;
  bit [SQE_W-1:0] sqe;
  bit [7:0] opcode;
  bit [7:0] check;
  mbo_dir_e dir;
  int unsigned length;
  longint unsigned prp1;
  longint unsigned prp2;
  int unsigned page;
  int unsigned first_bytes;

  // Data expectations
  byte unsigned h2d_data[];
  bit [31:0] d2h_nsid;
  bit [63:0] d2h_slba;
  bit written[];
  int unsigned written_count;
  int pending_writes;
  int pending_reads;
  bit read_error;
  bit write_error;
  int unsigned read_fail_at;
  longint unsigned frames[$];

  // PRP pages and list
  int unsigned pages;
  longint unsigned page_addr[$];
  int page_of[longint unsigned];
  bit list;
  longint unsigned slot_addr[$];
  longint unsigned slot_value[$];
  bit slot_chain[$];
  int unsigned first_group;
  mbo_ref_list_fault list_faults[$];
  int list_fail_slot = -1;
  bit [7:0] list_fail_code = ERR_NONE;
  bit [7:0] list_code = ERR_NONE;
  int unsigned list_fail_at;
  bit list_before_release;
  int list_outcome;
  int pending_list_reads;
  int unsigned list_reads;
  int unsigned read_bytes;
  int unsigned read_bytes_at_cpl;
  longint unsigned read_lo[$];
  longint unsigned read_hi[$];
  int unsigned write_bursts;
  string write_trace;
  bit [63:0] cpl_cycle;

  // SQ head reported in the CQE
  int unsigned cqe_sq_head;

  // Early completion and a cut H2D stream
  bit early;
  bit cut_seen;

  // Completion
  bit status_known;
  bit [14:0] status;
  bit [31:0] dw0;
  bit [31:0] dw1;
  int tag = -1;
  int forced_status = -1;
  int dispatches;
  int reports;
  int data_reports;
  bit h2d_checked;
  int cqes;
  bit consumed;
  bit fetched;
  bit lost;
  bit [63:0] submit_cycle;

  // Cycle of the hand-over or the parser's record, whichever came
  bit [63:0] outcome_cycle;

  // Disable of the function: data closed at the CC.EN write, lost with its queue at CSTS.RDY clear
  bit closed;
  bit disable_lost;

  // Transfer still under way when bus mastering of the function was cleared
  bit bme_exposed;
  bit frames_back;
  bit cpl_sent;

  function string name();
    return $sformatf("fn %0d SQ %0d CID %h (opcode %h)", fn, sqid, cid, opcode);
  endfunction
endclass

class mbo_ref_sq;
  int fn;
  int qid;
  longint unsigned base;
  int unsigned size;
  int cqid;
  int unsigned host_tail;
  int unsigned db_tail;
  int unsigned fetch_low;
  bit failed;
  bit [63:0] failed_cycle;
  mbo_ref_cmd by_index[int unsigned];
  bit fetched[int unsigned];
  int unsigned fetch_reads;
  int unsigned dispatch_order[$];

  // Host progress, for the driver's waits
  int unsigned consumed;
  event moved;
endclass

class mbo_ref_cq;
  int fn;
  int qid;
  longint unsigned base;
  int unsigned size;
  int vector;
  bit ien;
  int unsigned tail;
  bit phase = 1;
  int unsigned db_head;
  int unsigned host_head;
  bit host_phase = 1;
  int unsigned posted;
  mbo_ref_cmd post_order[$];

  // CQE writes seen at the host port, which wake the host's consumer
  int unsigned writes;
  event wake;

  function void notify();
    ->wake;
    ->mbo_wait::cq_wake;
  endfunction
endclass

class mbo_ref_error_range;
  longint unsigned lo;
  longint unsigned hi;
  bit on_write;
endclass

class mbo_ref_expect;
  bit [7:0] code;
  int fn;
  int qid = -1;
  longint info = -1;
  int min_count = 1;
  int max_count = 1;
  int seen;
  bit tagless = 1;
endclass

class mbo_ref_model;
  int unsigned queues_per_func = TB_QUEUES_PER_FUNC;

  // Tables loaded by firmware
  mbo_opcode_ent_t io_table[256];
  mbo_opcode_ent_t admin_table[256];
  mbo_ns_ent_t ns_table[TB_FUNCS][NS_PER_FUNC];
  bit [3:0] mps[TB_FUNCS];

  // Queues and commands
  mbo_ref_sq sqs[int];
  mbo_ref_cq cqs[int];
  mbo_ref_cmd cmds[longint unsigned];
  mbo_ref_cmd history[$];
  mbo_ref_error_range error_ranges[$];
  mbo_ref_expect expects[$];

  // Last queue found in each 4 KiB page
  mbo_ref_sq sq_page[longint unsigned];
  mbo_ref_cq cq_page[longint unsigned];

  // MSI-X table as programmed
  longint unsigned msix_addr[int];
  bit [31:0] msix_data[int];
  int msix_vector_at[longint unsigned];

  function new();
    foreach (io_table[i]) io_table[i] = '0;
    foreach (admin_table[i]) admin_table[i] = '0;
    foreach (ns_table[f, n]) ns_table[f][n] = '0;
    foreach (mps[f]) mps[f] = 0;
  endfunction

  // Table content the firmware model loads
  function void set_opcode(bit admin, bit [7:0] opcode, mbo_dir_e dir, mbo_len_rule_e rule,
                           int unsigned fixed_dwords = 0);
    mbo_opcode_ent_t entry = '0;
    entry.supported = 1;
    entry.dir = dir;
    entry.len_rule = rule;
    entry.fixed_dwords = 22'(fixed_dwords);
    if (admin) admin_table[opcode] = entry;
    else io_table[opcode] = entry;
  endfunction

  function void load_standard_tables();
    set_opcode(0, 8'h00, DIR_NONE, LEN_NONE);
    set_opcode(0, 8'h01, DIR_H2D, LEN_BLOCKS);
    set_opcode(0, 8'h02, DIR_D2H, LEN_BLOCKS);
    set_opcode(1, 8'h00, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h01, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h04, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h05, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h06, DIR_D2H, LEN_FIXED, 1024);
    set_opcode(1, 8'h09, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h0A, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'hC1, DIR_H2D, LEN_DWORDS);
    set_opcode(1, 8'hC2, DIR_D2H, LEN_DWORDS);
    for (int f = 0; f < TB_FUNCS; f++) begin
      ns_table[f][0] = 3'b001;
      ns_table[f][1] = 3'b111;
    end
  endfunction

  function int gq(int fn, int qid);
    return fn * int'(queues_per_func) + qid;
  endfunction

  function longint unsigned key(int fn, int sqid, bit [15:0] cid);
    return {32'(fn), 16'(sqid), cid};
  endfunction

  function int unsigned page_size(int fn);
    return 32'd4096 << mps[fn];
  endfunction

  // Queue creation
  function mbo_ref_cq add_cq(int fn, int qid, longint unsigned base, int unsigned size,
                             int vector, bit ien);
    mbo_ref_cq cq = new;
    cq.fn = fn;
    cq.qid = qid;
    cq.base = base;
    cq.size = size;
    cq.vector = vector;
    cq.ien = ien;
    cqs[gq(fn, qid)] = cq;
    return cq;
  endfunction

  function mbo_ref_sq add_sq(int fn, int qid, longint unsigned base, int unsigned size, int cqid);
    mbo_ref_sq sq = new;
    sq.fn = fn;
    sq.qid = qid;
    sq.base = base;
    sq.size = size;
    sq.cqid = cqid;
    sqs[gq(fn, qid)] = sq;
    return sq;
  endfunction

  function void delete_sq(int fn, int qid);
    sqs.delete(gq(fn, qid));
  endfunction

  function void delete_cq(int fn, int qid);
    cqs.delete(gq(fn, qid));
  endfunction

  // Queue lookup by host address
  // The last queue found in each 4 KiB page is remembered and used only while it is still
  // listed and covers the address, so queues deleted or replaced behind the model's back are
  // found again by the full scan.
  function bit sq_has(mbo_ref_sq sq, longint unsigned addr);
    int g = gq(sq.fn, sq.qid);
    return sqs.exists(g) && sqs[g] == sq && addr >= sq.base && addr < sq.base + 64'(64 * sq.size);
  endfunction

  function bit cq_has(mbo_ref_cq cq, longint unsigned addr);
    int g = gq(cq.fn, cq.qid);
    return cqs.exists(g) && cqs[g] == cq && addr >= cq.base && addr < cq.base + 64'(16 * cq.size);
  endfunction

  function mbo_ref_sq sq_at(longint unsigned addr);
    longint unsigned page = addr & ~64'hFFF;
    if (sq_page.exists(page) && sq_has(sq_page[page], addr)) return sq_page[page];
    foreach (sqs[i]) begin
      if (addr >= sqs[i].base && addr < sqs[i].base + 64'(64 * sqs[i].size)) begin
        sq_page[page] = sqs[i];
        return sqs[i];
      end
    end
    return null;
  endfunction

  function mbo_ref_cq cq_at(longint unsigned addr);
    longint unsigned page = addr & ~64'hFFF;
    if (cq_page.exists(page) && cq_has(cq_page[page], addr)) return cq_page[page];
    foreach (cqs[i]) begin
      if (addr >= cqs[i].base && addr < cqs[i].base + 64'(16 * cqs[i].size)) begin
        cq_page[page] = cqs[i];
        return cqs[i];
      end
    end
    return null;
  endfunction

  // Parser checks, first failing one decides
  function bit [7:0] parse_check(int fn, bit admin, bit [SQE_W-1:0] sqe,
                                 output int unsigned length);
    bit [7:0] opcode = sqe[7:0];
    mbo_opcode_ent_t entry = admin ? admin_table[opcode] : io_table[opcode];
    bit [31:0] dw0 = sqe[31:0];
    bit [31:0] nsid = sqe[63:32];
    bit [63:0] prp1 = sqe[255:192];
    bit [63:0] prp2 = sqe[319:256];
    bit [31:0] cdw10 = sqe[351:320];
    bit [31:0] cdw12 = sqe[415:384];
    longint unsigned bytes = 0;
    longint unsigned page = 64'(page_size(fn));
    longint unsigned pages;

    length = 0;
    if (!entry.supported || entry.dir == DIR_BIDI) return ERR_CMD_OPCODE;
    if (dw0[9:8] != 0 || dw0[15:14] != 0) return ERR_CMD_FIELD;
    if (entry.len_rule == LEN_BLOCKS) begin
      if (nsid < 1 || nsid > 16) return ERR_CMD_NAMESPACE;
      if (!ns_table[fn][nsid-1].valid) return ERR_CMD_NAMESPACE;
    end
    case (entry.len_rule)
      LEN_BLOCKS: begin
        mbo_ns_ent_t ns = ns_table[fn][nsid-1];
        bytes = (64'(cdw12[15:0]) + 1) << (9 + int'(ns.lbads));
      end
      LEN_FIXED: bytes = 64'(entry.fixed_dwords) * 4;
      LEN_DWORDS: bytes = (64'(cdw10) + 1) * 4;
      default: bytes = 0;
    endcase
    if (entry.dir == DIR_NONE) bytes = 0;
    if (bytes > 64'(MAX_XFER_BYTES)) return ERR_CMD_LENGTH;
    length = int'(bytes);
    if (prp1[1:0] != 0) return ERR_CMD_PRP_OFFSET;
    pages = (prp1 % page + bytes + page - 1) / page;
    if (pages == 2 && prp2 % page != 0) return ERR_CMD_PRP_OFFSET;
    if (pages > 2 && prp2[2:0] != 0) return ERR_CMD_PRP_OFFSET;
    return ERR_NONE;
  endfunction

  // Suggested status for a reported command
  function bit [14:0] reported_status(bit [7:0] code);
    case (code)
      ERR_CMD_OPCODE: return 15'h0001;
      ERR_CMD_FIELD, ERR_CMD_LENGTH: return 15'h0002;
      ERR_CMD_NAMESPACE: return 15'h000B;
      ERR_CMD_PRP_OFFSET: return 15'h0013;
      ERR_CMD_SQ_DELETING: return 15'h0008;
      ERR_LIST_READ: return STATUS_DATA_XFER_ERROR;
      ERR_LIST_ENTRY: return STATUS_PRP_OFFSET_INVALID;
      default: return 15'h0006;
    endcase
  endfunction

  // Build the record of a command the host is about to submit
  function mbo_ref_cmd new_cmd(mbo_ref_sq sq, bit [SQE_W-1:0] sqe);
    mbo_ref_cmd c = new;
    mbo_opcode_ent_t entry;
    c.fn = sq.fn;
    c.sqid = sq.qid;
    c.cqid = sq.cqid;
    c.admin = sq.qid == 0;
    c.sqe = sqe;
    c.cid = sqe[31:16];
    c.opcode = sqe[7:0];
    c.check = parse_check(c.fn, c.admin, sqe, c.length);
    entry = c.admin ? admin_table[c.opcode] : io_table[c.opcode];
    c.dir = c.check == ERR_NONE && c.length != 0 ? mbo_dir_e'(entry.dir) : DIR_NONE;
    if (c.check != ERR_NONE) c.length = 0;
    c.prp1 = sqe[255:192];
    c.prp2 = sqe[319:256];
    c.page = page_size(c.fn);
    c.first_bytes = c.page - int'(c.prp1 % 64'(c.page));
    c.written = new[c.length];

    // D2H content key, as the data source uses it
    if (c.admin) begin
      c.d2h_nsid = 0;
      c.d2h_slba = c.opcode == 8'h06 ? {56'd0, sqe[327:320]} : {32'd0, sqe[415:384]};
    end else begin
      c.d2h_nsid = sqe[63:32];
      c.d2h_slba = sqe[383:320];
    end
    if (c.check != ERR_NONE) begin
      c.status_known = 1;
      c.status = reported_status(c.check);
    end
    return c;
  endfunction

  function void register(mbo_ref_cmd c);
    cmds[key(c.fn, c.sqid, c.cid)] = c;
    history.push_back(c);
  endfunction

  function mbo_ref_cmd find(int fn, int sqid, bit [15:0] cid);
    longint unsigned k = key(fn, sqid, cid);
    if (!cmds.exists(k)) return null;
    return cmds[k];
  endfunction

  // Entries of a failed SQ that were never fetched stay in host memory
  function bit abandoned(mbo_ref_cmd c);
    int g = gq(c.fn, c.sqid);
    return c.lost || (!c.fetched && sqs.exists(g) && sqs[g].failed);
  endfunction

  function void retire(mbo_ref_cmd c);
    cmds.delete(key(c.fn, c.sqid, c.cid));
  endfunction

  // Disable rule at CSTS.RDY clear: a command with its CQE written is complete, every other one
  // is lost with its queue, and every queue of the function is gone.
  function void disable_function(int fn, output int unsigned completed, output int unsigned lost);
    int doomed[$];
    completed = 0;
    lost = 0;
    foreach (history[i]) begin
      mbo_ref_cmd c = history[i];
      if (c.fn != fn || c.consumed || c.lost) continue;
      if (c.cqes != 0) begin
        c.consumed = 1;
        retire(c);
        completed++;
      end else begin
        c.lost = 1;
        c.disable_lost = 1;
        lost++;
      end
    end
    foreach (sqs[g]) if (sqs[g].fn == fn) doomed.push_back(g);
    foreach (doomed[i]) sqs.delete(doomed[i]);
    doomed.delete();
    foreach (cqs[g]) if (cqs[g].fn == fn) doomed.push_back(g);
    foreach (doomed[i]) cqs.delete(doomed[i]);
  endfunction

  // Data pages and list slots, read back from host memory as the host wrote them
  function void plan_prps(mbo_ref_cmd c, mbo_host_mem mem);
    longint unsigned page = 64'(c.page);
    longint unsigned addr;
    int unsigned remaining;

    c.pages = c.length == 0 ? 0 : int'((c.prp1 % page + 64'(c.length) + page - 1) / page);
    c.page_addr.delete();
    c.page_of.delete();
    c.slot_addr.delete();
    c.slot_value.delete();
    c.slot_chain.delete();
    c.list = c.pages > 2;
    c.list_fail_at = c.length;
    if (c.pages == 0) return;
    c.page_addr.push_back(c.prp1 & ~(page - 1));
    if (c.pages == 2) c.page_addr.push_back(c.prp2);
    if (c.list) begin
      addr = c.prp2;
      remaining = c.pages - 1;
      while (remaining != 0) begin
        longint unsigned page_end = (addr | (page - 1)) + 1;
        int unsigned room = int'((page_end - addr) / 8);
        if (remaining > room) begin
          for (int unsigned k = 0; k + 1 < room; k++) add_slot(c, addr + 64'(8 * k), 0, mem);
          add_slot(c, page_end - 8, 1, mem);
          remaining -= room - 1;
          addr = mem.read64(page_end - 8);

          // Stop at a chain pointer with bits 2:0 set, which the walker does not follow
          if (addr % 8 != 0) break;
        end else begin
          for (int unsigned k = 0; k < remaining; k++) add_slot(c, addr + 64'(8 * k), 0, mem);
          remaining = 0;
        end
      end

      // First group ends at a 512-byte boundary of the list
      c.first_group = group_end_of(c, 0);
    end
    for (int unsigned p = 1; p < c.pages; p++)
      if (!c.page_of.exists(c.page_addr[p])) c.page_of[c.page_addr[p]] = int'(p);
    predict_list_errors(c);
  endfunction

  function void add_slot(mbo_ref_cmd c, longint unsigned addr, bit chain, mbo_host_mem mem);
    longint unsigned value = mem.read64(addr);
    c.slot_addr.push_back(addr);
    c.slot_value.push_back(value);
    c.slot_chain.push_back(chain);
    if (!chain) c.page_addr.push_back(value);
  endfunction

  // Every list error of a command, in slot order. The earliest decides which pages move no
  // data, while the record carries the one the walker finds first, which the scoreboard works
  // out from the list reads it sees return.
  function void predict_list_errors(mbo_ref_cmd c);
    int unsigned data_slots = 0;
    int unsigned group_start = 0;
    c.list_faults.delete();
    c.list_fail_slot = -1;
    c.list_fail_code = ERR_NONE;
    c.list_code = ERR_NONE;
    c.list_fail_at = c.length;
    c.list_before_release = 0;
    if (!c.list || c.check != ERR_NONE) return;
    while (group_start < c.slot_addr.size()) begin
      int unsigned group_end = group_end_of(c, group_start);
      longint unsigned lo = c.slot_addr[group_start] & ~64'h1F;
      longint unsigned hi = (c.slot_addr[group_end-1] & ~64'h1F) + 32;
      longint unsigned last_line = c.slot_addr[group_end-1] & ~64'h1F;

      // Fail a group whose read fails from its first entry
      if (range_fails(lo, hi, 0)) add_fault(c, group_start, ERR_LIST_READ, lo, hi, data_slots);

      // Fail from each misaligned entry on a line read intact
      for (int unsigned k = group_start; k < group_end; k++) begin
        longint unsigned line = c.slot_addr[k] & ~64'h1F;
        bit bad = c.slot_chain[k] ? c.slot_value[k] % 8 != 0 :
            c.slot_value[k] % 64'(c.page) != 0;
        if (bad && !range_fails(line, line + 32, 0))
          add_fault(c, k, ERR_LIST_ENTRY, line, line + 32, data_slots);
        if (!c.slot_chain[k]) data_slots++;
      end

      // The list pages behind a chain pointer that cannot be read are never reached
      if (c.slot_chain[group_end-1] && range_fails(last_line, last_line + 32, 0)) break;
      group_start = group_end;
    end
    if (c.list_faults.size() == 0) return;
    c.list_fail_slot = c.list_faults[0].slot;
    c.list_fail_code = c.list_faults[0].code;
    c.list_code = c.list_fail_code;
    c.list_fail_at = c.list_faults[0].fail_at;
    c.list_before_release = c.list_faults[0].slot < c.first_group;
  endfunction

  function void add_fault(mbo_ref_cmd c, int unsigned slot, bit [7:0] code, longint unsigned lo,
                          longint unsigned hi, int unsigned data_slots);
    mbo_ref_list_fault fault = new;
    fault.slot = slot;
    fault.code = code;
    fault.fail_at = c.first_bytes + data_slots * c.page;
    fault.lo = lo;
    fault.hi = hi;
    c.list_faults.push_back(fault);
  endfunction

  // A list read that returns with an error reveals the read errors of its lines, and one that
  // returns intact reveals the bad entries on its lines
  function void list_read_seen(mbo_ref_cmd c, longint unsigned lo, longint unsigned hi,
                               bit [1:0] resp, bit [63:0] cycle, bit done);
    foreach (c.list_faults[i]) begin
      mbo_ref_list_fault fault = c.list_faults[i];
      if (lo >= fault.hi || hi <= fault.lo) continue;
      if ((fault.code == ERR_LIST_READ) != (resp != RESP_OKAY)) continue;
      if (!fault.seen) begin
        fault.seen = 1;
        fault.first_cycle = cycle;
      end
      if (done && !fault.done) begin
        fault.done = 1;
        fault.last_cycle = cycle;
      end
    end
  endfunction

  // The record carries the first list error the walker found. The specification gives no time
  // from a list read's return to the walker's check, so every error whose read began within
  // the slack after the first revealing read had ended can be the first.
  function bit list_code_allowed(mbo_ref_cmd c, bit [7:0] code, bit [63:0] now,
                                 int unsigned slack);
    bit [63:0] settled = now;
    foreach (c.list_faults[i])
      if (c.list_faults[i].seen && c.list_faults[i].done && c.list_faults[i].last_cycle < settled)
        settled = c.list_faults[i].last_cycle;
    foreach (c.list_faults[i])
      if (c.list_faults[i].seen && c.list_faults[i].code == code &&
          c.list_faults[i].first_cycle <= settled + 64'(slack))
        return 1;
    return 0;
  endfunction

  function string list_faults_text(mbo_ref_cmd c);
    string text = "";
    foreach (c.list_faults[i]) begin
      mbo_ref_list_fault fault = c.list_faults[i];
      text = {text, $sformatf(" slot %0d code %h", fault.slot, fault.code)};
      if (fault.seen) text = {text, $sformatf(" read from cycle %0d", fault.first_cycle)};
      if (fault.done) text = {text, $sformatf(" to %0d", fault.last_cycle)};
    end
    return text == "" ? " none" : text;
  endfunction

  // Find a bad entry the walker read intact behind the deciding errors
  function bit entry_aside(mbo_ref_cmd c);
    if (c.list_code == ERR_LIST_ENTRY || c.list_fail_code == ERR_LIST_ENTRY) return 0;
    foreach (c.list_faults[i])
      if (c.list_faults[i].seen && c.list_faults[i].code == ERR_LIST_ENTRY) return 1;
    return 0;
  endfunction

  // Slot after the last one of the group that starts at a slot. A group ends at a 512-byte
  // boundary of the list and at the end of a list page.
  function int unsigned group_end_of(mbo_ref_cmd c, int unsigned start);
    int unsigned k = start + 1;
    while (k < c.slot_addr.size() && c.slot_addr[k] % 512 != 0 &&
           c.slot_addr[k] == c.slot_addr[k-1] + 8)
      k++;
    return k;
  endfunction

  // 32-byte lines of list memory that the walker may read
  function void list_lines(mbo_ref_cmd c, ref longint unsigned lines[$]);
    lines.delete();
    foreach (c.slot_addr[k]) begin
      longint unsigned line = c.slot_addr[k] & ~64'h1F;
      if (lines.size() == 0 || lines[$] != line) lines.push_back(line);
    end
  endfunction

  // Stream byte to host address
  function longint unsigned host_addr(mbo_ref_cmd c, int unsigned s);
    longint unsigned page = 64'(c.page);
    longint unsigned at;
    int unsigned p;
    if (s < c.first_bytes || c.pages < 2) return c.prp1 + 64'(s);
    at = 64'(s - c.first_bytes);
    p = 1 + int'(at / page);
    if (p >= c.page_addr.size()) return c.prp2 + at;
    return c.page_addr[p] + at % page;
  endfunction

  // Host address to stream byte, -1 outside the command
  function longint stream_offset(mbo_ref_cmd c, longint unsigned addr);
    longint unsigned page = 64'(c.page);
    longint unsigned first = c.first_bytes < c.length ? 64'(c.first_bytes) : 64'(c.length);
    longint unsigned frame = addr & ~(page - 1);
    longint s;
    if (addr >= c.prp1 && addr < c.prp1 + first) return longint'(addr - c.prp1);
    if (c.length <= c.first_bytes || !c.page_of.exists(frame)) return -1;
    s = longint'(c.first_bytes) + (longint'(c.page_of[frame]) - 1) * longint'(page) +
        longint'(addr - frame);
    return s < longint'(c.length) ? s : -1;
  endfunction

  // A data read may cover only the 32-byte lines of the command's bytes in one page
  function bit read_allowed(mbo_ref_cmd c, longint unsigned lo, longint unsigned hi);
    longint unsigned page = 64'(c.page);
    longint unsigned first = c.first_bytes < c.length ? 64'(c.first_bytes) : 64'(c.length);
    longint unsigned seg_lo = c.prp1 & ~64'h1F;
    longint unsigned seg_hi = (c.prp1 + first + 31) & ~64'h1F;
    longint unsigned frame = lo & ~(page - 1);
    longint s;
    if (lo >= seg_lo && hi <= seg_hi) return 1;
    if (c.length <= c.first_bytes || !c.page_of.exists(frame)) return 0;
    if (hi > frame + page) return 0;
    s = longint'(c.first_bytes) + (longint'(c.page_of[frame]) - 1) * longint'(page);
    if (s >= longint'(c.list_fail_at)) return 0;
    return hi <= ((frame + 64'(longint'(c.length) - s) + 31) & ~64'h1F);
  endfunction

  function byte unsigned d2h_byte(mbo_ref_cmd c, int unsigned s);
    return mbo_d2h_byte(c.d2h_nsid, c.d2h_slba, s);
  endfunction

  // Injected host errors
  function void add_error(longint unsigned lo, longint unsigned hi, bit on_write);
    mbo_ref_error_range range = new;
    range.lo = lo;
    range.hi = hi;
    range.on_write = on_write;
    error_ranges.push_back(range);
  endfunction

  function bit range_fails(longint unsigned lo, longint unsigned hi, bit on_write);
    foreach (error_ranges[i])
      if (error_ranges[i].on_write == on_write && lo < error_ranges[i].hi &&
          hi > error_ranges[i].lo)
        return 1;
    return 0;
  endfunction

  // Data errors follow from the injected ranges and the 512-byte chunks of the transfer
  function void predict_data_errors(mbo_ref_cmd c);
    int unsigned s = 0;
    c.read_error = 0;
    c.write_error = 0;
    c.read_fail_at = c.length;
    while (s < c.length && s < c.list_fail_at) begin
      longint unsigned addr = host_addr(c, s);
      int unsigned seg_left = s < c.first_bytes ? c.first_bytes - s :
          c.page - (s - c.first_bytes) % c.page;
      int unsigned span = 512 - int'(addr % 512);
      if (span > seg_left) span = seg_left;
      if (span > c.length - s) span = c.length - s;
      if (c.dir == DIR_H2D && !c.read_error &&
          range_fails(addr & ~64'h1F, (addr + 64'(span) + 31) & ~64'h1F, 0)) begin
        c.read_error = 1;
        c.read_fail_at = s;
      end
      if (c.dir == DIR_D2H && range_fails(addr, addr + 64'(span), 1)) c.write_error = 1;
      s += span;
    end
  endfunction

  // Bytes from stream byte s to the end of its 512-byte host block, its page or the transfer
  function int unsigned block_span(mbo_ref_cmd c, int unsigned s);
    longint unsigned addr = host_addr(c, s);
    int unsigned seg_left = s < c.first_bytes ? c.first_bytes - s :
        c.page - (s - c.first_bytes) % c.page;
    int unsigned span = 512 - int'(addr % 512);
    if (span > seg_left) span = seg_left;
    if (span > c.length - s) span = c.length - s;
    return span;
  endfunction

  // 512-byte host blocks that the bytes of a transfer touch
  function int unsigned blocks_touched(mbo_ref_cmd c);
    int unsigned blocks = 0;
    for (int unsigned s = 0; s < c.length; s += block_span(c, s)) blocks++;
    return blocks;
  endfunction

  // Stream byte of the first chunk with a line that no host read of the command covered, the
  // length when every chunk was read
  function int unsigned first_unread(mbo_ref_cmd c);
    for (int unsigned s = 0; s < c.length; s += block_span(c, s)) begin
      longint unsigned lo = host_addr(c, s) & ~64'h1F;
      longint unsigned hi = (host_addr(c, s) + 64'(block_span(c, s)) + 31) & ~64'h1F;
      for (longint unsigned line = lo; line < hi; line += 32) begin
        bit found = 0;
        foreach (c.read_lo[i]) begin
          if (line >= c.read_lo[i] && line < c.read_hi[i]) begin
            found = 1;
            break;
          end
        end
        if (!found) return s;
      end
    end
    return c.length;
  endfunction

  // CQE status after the data-error substitution
  function bit [14:0] expected_status(mbo_ref_cmd c);
    if (c.check != ERR_NONE) return reported_status(c.check);
    if (c.list_outcome == 1) return reported_status(c.list_code);
    if (c.status != 0) return c.status;
    if (c.list_code == ERR_LIST_ENTRY || c.list_fail_code == ERR_LIST_ENTRY)
      return STATUS_PRP_OFFSET_INVALID;
    if (c.list_code == ERR_LIST_READ || c.read_error || c.write_error)
      return STATUS_DATA_XFER_ERROR;
    return 0;
  endfunction

  // CQE status a command may carry. A bad entry read intact behind the deciding errors of a
  // released command may or may not have been marked on the tag, so PRP Offset Invalid is
  // allowed there as well as the expected Data Transfer Error.
  function bit status_allowed(mbo_ref_cmd c, bit [14:0] status);
    bit [14:0] expected = expected_status(c);
    if (status == expected) return 1;
    return expected == STATUS_DATA_XFER_ERROR && status == STATUS_PRP_OFFSET_INVALID &&
        c.list_outcome == 2 && entry_aside(c);
  endfunction

  // SQ head in a CQE lies past the command's entry and not past the rung tail
  function bit head_ok(mbo_ref_sq sq, mbo_ref_cmd c, int unsigned head);
    int unsigned after = (c.slot + 1) % sq.size;
    int unsigned to_head = (head + sq.size - after) % sq.size;
    int unsigned to_tail = (sq.db_tail % sq.size + sq.size - after) % sq.size;
    if (head >= sq.size) return 0;
    return to_head <= to_tail;
  endfunction

  // Records that must appear on the error stream
  function mbo_ref_expect expect_record(bit [7:0] code, int fn, int qid = -1, longint info = -1,
                                        int min_count = 1, int max_count = 1);
    mbo_ref_expect e = new;
    e.code = code;
    e.fn = fn;
    e.qid = qid;
    e.info = info;
    e.min_count = min_count;
    e.max_count = max_count;
    expects.push_back(e);
    return e;
  endfunction

  function bit record_matches(mbo_ref_expect e, mbo_err_rec_t r);
    if (r.code != e.code || int'(r.fn) != e.fn) return 0;
    if (e.qid >= 0 && int'(r.qid) != e.qid) return 0;
    if (e.info >= 0 && longint'(r.info) != e.info) return 0;
    return 1;
  endfunction

  // MSI-X vectors as the host programs them
  function void set_msix(int fn, int vector, longint unsigned addr, bit [31:0] data);
    int v = gq(fn, vector);
    msix_addr[v] = addr;
    msix_data[v] = data;
    msix_vector_at[addr] = v;
  endfunction
endclass
