// Host write mover unit testbench

module tb_mbo_wr_mover
  import mbo_pkg::*;
  import tb_mbo_mover_pkg::*;
#(
    parameter int CONTEXTS   = mbo_wr_pkg::WR_CONTEXTS,
    parameter bit HOLD_CASES = 1'b0
);

  // Waive unused bits for the whole bench. Model variables are plain ints wider than the
  // fields they feed.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int NUM_FUNCS = PF_FUNCS;
  localparam int TAGS = num_tags_of(NUM_FUNCS);
  localparam int WR_IDS = ID_WR_NUM;
  localparam int CLOSED_TAG_BASE = 1000;
  localparam int CLOSED_TAGS = 24;
  localparam int RANDOM_COMMANDS = 600;
  localparam int EVICT_COMMANDS = 200;
  localparam int RATE_COMMANDS = 48;
  localparam int RATE_LATENCY = 460;
  localparam int SPREAD_COMMANDS = 1500;
  localparam int SPREAD_TAGS = 64;
  localparam int SPREAD_BYTES = 4096;
  localparam int INTERLEAVE_COMMANDS = 192;
  // Keep one tag per context in the interleave phase, so its model of one context per tag holds
  // at every build size. The eviction and spread phases run more tags than contexts.
  localparam int INTERLEAVE_TAGS = (CONTEXTS < 32) ? CONTEXTS : 32;
  localparam int INTERLEAVE_BYTES = 16384;
  localparam real W_BUSY_MIN = 0.90;
  localparam int OPEN_ROUNDS = 12;
  localparam int OPEN_COMMANDS = 36;
  localparam int OPEN_BYTES_MIN = 1024;
  localparam int OPEN_BYTES_MAX = 12288;
  localparam int SLOW_ROUNDS = 2;
  localparam int SLOW_COMMANDS = 150;
  localparam int SLOW_LATENCY_MIN = 455;
  localparam int SLOW_LATENCY_MAX = 465;
  localparam int SLOW_BYTES_MIN = 256;
  localparam int SLOW_BYTES_MAX = 1024;
  localparam int SLOW_CROWDED_MIN = 1000;
  // Drains come this late in the late drain phase, far past any wait a context could afford.
  localparam int LATE_DRAIN_DELAY = 2000;
  localparam int LATE_WAITING_MIN = 1000;
  // Beats of other tags sent after the stale stretch, which must be dropped before its tag
  // is used again.
  localparam int STALE_BEATS = 4200;
  // The random-read target of 609 completions of 4 KiB per 100,000 cycles needs the stream
  // busy for 78% of cycles.
  localparam real SPREAD_BUSY_MIN = 0.78;
  localparam int TIMEOUT = 400000;
  localparam int PORT_DELAY = 3;
  localparam int PORT_COMMANDS = 8;
  localparam int PORT_HOLD_CYCLES = 6000;
  localparam int RECORD_COMMANDS = 4;
  localparam int RECORD_HOLD_CYCLES = 4000;
  localparam int RECORD_CLOSED_JOBS = 16;
  // A drain may wait for its own writes and records, so allow it this long once they are done.
  localparam int STARVE_CYCLES = 6000;
  localparam int STARVE_TAGS_MAX = 800;
  localparam int STARVE_ERROR_PERCENT = 50;
  localparam int STARVE_DRAIN_LIMIT = 300;
  localparam int STARVE_DRAINS_MIN = 100;
  localparam int CLOSE_TAG = 7;
  // The slow tag sends a packet each time this many beats of another tag have passed.
  localparam int SLOW_TAG = 9;
  localparam int SLOW_TAG_GAP = 4200;
  localparam int SLOW_TAG_BYTES = 2048;
  localparam int CLOSE_WAIT = 1000;
  // Eviction rate case
  // Walker answers come up to 10 cycles after the request, about the walker's latency in the
  // top-level testbench, because the eviction waits for walker round trips.
  localparam int EVICT_TAGS = 96;
  localparam int EVICT_BYTES = 1024;
  localparam int EVICT_WALK_LATENCY = 10;
  localparam int EVICT_WARMUP = 2000;
  localparam int EVICT_WINDOW = 10000;
  localparam int EVICT_LEFT_MIN = 95;
  localparam real EVICT_RATE_MIN = 0.095;

  logic clk;
  logic rst_n;

  `include "dv/unit/common/tb_mbo_wr_cpl_wires.svh"
  `include "dv/unit/common/tb_mbo_wr_mover_dut.svh"

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Commands by tag
  bit              tag_in_use         [       TAGS];
  bit              walk_open          [       TAGS];
  int unsigned     walk_cursor        [       TAGS];
  int unsigned     cmd_serial         [       TAGS];
  int unsigned     cmd_fn             [       TAGS];
  longint unsigned cmd_prp1           [       TAGS];
  longint unsigned cmd_prp2           [       TAGS];
  int unsigned     cmd_mps            [       TAGS];
  int unsigned     cmd_length         [       TAGS];
  int unsigned     cmd_sent_beats     [       TAGS];
  int unsigned     cmd_beats          [       TAGS];
  bit              cmd_excess         [       TAGS];
  int unsigned     cmd_acked          [       TAGS];
  int unsigned     cmd_written        [       TAGS];
  int unsigned     cmd_failed         [       TAGS];
  int unsigned     cmd_derrs          [       TAGS];
  int unsigned     cmd_records        [       TAGS];
  int unsigned     cmd_excess_records [       TAGS];
  bit              drain_expected     [       TAGS];
  int unsigned     cmd_records_out    [       TAGS];
  bit              cmd_drain_waited   [       TAGS];
  bit              byte_written       [       TAGS]      [int unsigned];
  int              tag_writes         [       TAGS];
  int              tag_full_writes    [       TAGS];
  int              last_b_cycle       [       TAGS];
  int              last_taken_cycle   [       TAGS];
  int              drain_done_cycle   [       TAGS];
  int              drain_accept_cycle [       TAGS];
  int              ready_snapshot     [       TAGS];
  int              records_taken;
  bit              starve_phase;
  int              starve_drains;
  int              starve_worst;
  int              starve_worst_tag;
  int              starve_worst_passed;
  bit              close_phase;
  int              close_records;
  int              probes;

  // Host blocks owned by commands
  int              block_owner        [longint unsigned];

  // D2H source jobs
  int unsigned     jobs               [          $];
  int              job_current;
  int unsigned     packet_left;
  bit              presenting;

  // Walker, host and drain models
  mbo_chunk_rsp_t  walk_pipe          [          $];
  int              walk_due           [          $];
  mbo_ax_t         aw_queue           [          $];
  mbo_w_t          w_queue            [          $];
  int unsigned     aw_bytes_queue     [          $];
  int              w_beat_index;
  longint unsigned w_next_addr;
  int unsigned     w_bytes;
  int              w_tag;
  int              b_due              [     WR_IDS]      [$];
  int              b_tag              [     WR_IDS]      [$];
  int unsigned     b_bytes            [     WR_IDS]      [$];
  bit              b_fail             [     WR_IDS]      [$];
  bit              id_outstanding     [     WR_IDS];
  int unsigned     drain_queue        [          $];
  int unsigned     retire_queue       [          $];
  int              retire_due         [          $];
  int              drain_due          [          $];
  int unsigned     closed_jobs        [CLOSED_TAGS];
  int unsigned     closed_records     [CLOSED_TAGS];
  mbo_err_rec_t    port_records       [          $];
  int              port_due           [          $];
  bit              port_held;
  int              drains_behind_port;

  // Knobs per phase
  int              max_active;
  int              max_started;
  int              max_packet;
  int              gap_percent;
  int              walk_ready_percent;
  int              walk_latency_max;
  int              aw_ready_percent;
  int              w_ready_percent;
  int              b_latency_min;
  int              b_latency_max;
  int              b_error_percent;
  int              excess_percent;
  int              closed_percent;
  int              drain_delay_max;
  int              drain_delay_min;
  int              err_ready_percent;
  int unsigned     rate_length;
  bit              limit_open;
  int unsigned     length_min;
  int unsigned     length_max;

  // Counters
  int              cycle;
  int              errors;
  int              commands_made;
  int              commands_done;
  int              commands_drained;
  int              commands_sent;
  int              commands_written;
  int              tags_started;
  int              closed_in_flight;
  int              evictions;
  int              record_full_cycles;
  int              writes_seen;
  int              full_writes;
  int              predicted_writes;
  int              predicted_full;
  int              offset_seen        [          8];
  int              mid_beat_endings;
  int              switches;
  int              excess_commands;
  int              failed_writes;
  int              drain_at_once;
  int              beats_accepted;
  int              rate_first_cycle;
  int              rate_last_cycle;
  int              rate_beats;
  bit              rate_phase;
  bit              w_phase;
  int              w_beats;
  int              w_first_cycle;
  int              w_last_cycle;
  bit              drain_taken;
  int              last_tid;
  int              forced_tag;
  int              stale_mark;
  bit              slow_phase;
  int              crowded_cycles;
  bit              late_phase;
  int              late_cycles;

  // Derive D2H data from the command and stream offset
  function automatic logic [7:0] stream_byte(input int unsigned tag, input int unsigned s);
    longint unsigned x;
    x = {32'(cmd_serial[tag]), 32'(s)} ^ 64'h9e37_79b9_7f4a_7c15;
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 29);
    return x[7:0];
  endfunction

  // Map a stream byte to its host address
  function automatic longint unsigned host_address(input int unsigned tag, input int unsigned s);
    return prp_address(cmd_prp1[tag], cmd_prp2[tag], cmd_mps[tag], s);
  endfunction

  // Map a host address back to a stream byte, or -1
  function automatic longint stream_offset(input int unsigned tag, input longint unsigned addr);
    longint unsigned page;
    longint unsigned first_bytes;
    page        = 64'd4096 << cmd_mps[tag];
    first_bytes = page - (cmd_prp1[tag] % page);
    if (addr >= cmd_prp1[tag] && addr < cmd_prp1[tag] + first_bytes) return addr - cmd_prp1[tag];
    if (addr >= cmd_prp2[tag] && addr < cmd_prp2[tag] + page)
      return first_bytes + (addr - cmd_prp2[tag]);
    return -1;
  endfunction

  // Bytes to the next 512-byte or page boundary
  function automatic int unsigned chunk_room(input int unsigned tag, input int unsigned s);
    longint unsigned addr;
    addr = host_address(tag, s);
    return 512 - int'(addr % 512);
  endfunction

  // Translate a chunk from the PRP rules
  function automatic mbo_chunk_rsp_t walk_chunk(input int unsigned tag,
                                                input int unsigned max_bytes);
    mbo_chunk_rsp_t rsp;
    int unsigned length;
    rsp     = '0;
    rsp.tag = TAG_W'(tag);
    if (tag >= TAGS || !walk_open[tag] || walk_cursor[tag] == cmd_length[tag]) begin
      rsp.status = CHUNK_CLOSED;
      if (tag < TAGS) rsp.fn = FN_W'(cmd_fn[tag]);
      return rsp;
    end
    length = cmd_length[tag] - walk_cursor[tag];
    if (max_bytes < length) length = max_bytes;
    if (chunk_room(tag, walk_cursor[tag]) < length) length = chunk_room(tag, walk_cursor[tag]);
    rsp.fn     = FN_W'(cmd_fn[tag]);
    rsp.addr   = host_address(tag, walk_cursor[tag]);
    rsp.length = CHUNK_W'(length);
    walk_cursor[tag] += length;
    rsp.last   = walk_cursor[tag] == cmd_length[tag];
    rsp.status = CHUNK_OK;
    return rsp;
  endfunction

  // Count the writes of a command split at every 512-byte boundary
  task automatic predict_writes(input int unsigned tag);
    int unsigned s;
    int unsigned length;
    s = 0;
    while (s < cmd_length[tag]) begin
      length = cmd_length[tag] - s;
      if (chunk_room(tag, s) < length) length = chunk_room(tag, s);
      predicted_writes++;
      if (length == 512) predicted_full++;
      s += length;
    end
  endtask

  // Claim the host blocks of a command, or report a clash
  function automatic bit claim_blocks(input int unsigned tag);
    longint unsigned first;
    longint unsigned last;
    first = host_address(tag, 0) >> 9;
    last  = host_address(tag, cmd_length[tag] - 1) >> 9;
    for (int unsigned s = 0; s < cmd_length[tag]; s += 512) begin
      if (block_owner.exists(host_address(tag, s) >> 9)) return 1'b0;
    end
    if (block_owner.exists(first) || block_owner.exists(last)) return 1'b0;
    for (int unsigned s = 0; s < cmd_length[tag]; s += 512) begin
      block_owner[host_address(tag, s)>>9] = int'(tag);
    end
    block_owner[first] = int'(tag);
    block_owner[last]  = int'(tag);
    return 1'b1;
  endfunction

  // Create one command and its D2H job
  task automatic new_command(input bit rate);
    int unsigned tag;
    int unsigned roll;
    int unsigned mps;
    longint unsigned page;
    longint unsigned offset;
    int unsigned limit;
    do begin
      tag = (pick(4) == 0) ? ADMIN_TAG_BASE + pick(admin_tags_of(NUM_FUNCS)) :
          pick(CLOSED_TAG_BASE);
    end while (tag_in_use[tag]);
    if (forced_tag >= 0) tag = forced_tag;
    forever begin
      roll = pick(100);
      mps = rate ? 4 : (roll < 70) ? 0 : (roll < 85) ? 4 : 1 + pick(3);
      page = 64'd4096 << mps;
      offset = 4 * longint'(pick(int'(page / 4)));
      roll = pick(100);
      if (roll < 30) offset = 4 * longint'(pick(8));
      else if (roll < 40) offset = page - 4 * (longint'(pick(16)) + 1);
      else if (roll < 55) offset = 512 * longint'(pick(int'(page / 512))) + 4 * longint'(pick(8));
      if (rate) offset = 4 * longint'(pick(8));
      limit         = int'(2 * page - offset);
      cmd_mps[tag]  = mps;
      cmd_prp1[tag] = ({$urandom(), $urandom()} & ~(page - 1) & 64'h0000_ffff_ffff_ffff) | offset;
      cmd_prp2[tag] = {$urandom(), $urandom()} & ~(page - 1) & 64'h0000_ffff_ffff_ffff;
      roll          = pick(100);
      if (rate) cmd_length[tag] = rate_length - 4 * pick(8);
      else if (length_max != 0) begin
        cmd_length[tag] = length_min + 4 * pick((length_max - length_min) / 4 + 1);
      end
      else if (roll < 20) cmd_length[tag] = 4 * (1 + pick(40));
      else if (roll < 50) cmd_length[tag] = 4 * (1 + pick(1200));
      else if (roll < 60) cmd_length[tag] = limit;
      else if (roll < 80) cmd_length[tag] = 512 * (1 + pick(16)) - 4 * pick(8);
      else cmd_length[tag] = 4 * (1 + pick(limit / 4));
      if (cmd_length[tag] > limit) cmd_length[tag] = limit;
      if (cmd_length[tag] == 0) cmd_length[tag] = 4;
      if (claim_blocks(tag)) break;
    end
    commands_made++;
    tag_in_use[tag]         = 1'b1;
    walk_open[tag]          = 1'b1;
    walk_cursor[tag]        = 0;
    cmd_serial[tag]         = commands_made;
    cmd_fn[tag]             = pick(32);
    cmd_excess[tag]         = !rate && chance(excess_percent);
    cmd_beats[tag]          = (cmd_length[tag] + 31) / 32 + (cmd_excess[tag] ? 1 + pick(40) : 0);
    cmd_sent_beats[tag]     = 0;
    cmd_acked[tag]          = 0;
    cmd_written[tag]        = 0;
    cmd_failed[tag]         = 0;
    cmd_derrs[tag]          = 0;
    cmd_records[tag]        = 0;
    cmd_excess_records[tag] = 0;
    tag_writes[tag]         = 0;
    tag_full_writes[tag]    = 0;
    drain_expected[tag]     = 1'b0;
    byte_written[tag].delete();
    if (cmd_excess[tag]) excess_commands++;
    offset_seen[int'(cmd_prp1[tag]%32)/4]++;
    if (cmd_length[tag] % 32 != 0) mid_beat_endings++;
    predict_writes(tag);
    jobs.push_back(tag);
  endtask

  // Start a D2H job on a tag that has no transfer
  task automatic new_closed_job();
    int unsigned index;
    int unsigned tag;
    index = pick(CLOSED_TAGS);
    tag   = CLOSED_TAG_BASE + index;
    foreach (jobs[i]) if (jobs[i] == tag) return;
    if (job_current == int'(tag)) return;
    cmd_serial[tag] = 0;
    cmd_length[tag] = 0;
    cmd_beats[tag]  = 16 + pick(9);
    closed_in_flight++;
    cmd_sent_beats[tag] = 0;
    closed_jobs[index]++;
    jobs.push_back(tag);
  endtask

  // Release a drained command
  task automatic retire_tag(input int unsigned tag);
    longint unsigned first;
    if (cmd_failed[tag] != cmd_derrs[tag] || cmd_failed[tag] != cmd_records[tag]) begin
      $display("ERROR tag %0d had %0d failed writes, %0d derrs and %0d records", tag,
               cmd_failed[tag], cmd_derrs[tag], cmd_records[tag]);
      errors++;
    end
    if ((cmd_beats[tag] > (cmd_length[tag] + 31) / 32) != (cmd_excess_records[tag] != 0)) begin
      $display("ERROR tag %0d sent %0d beats for %0d bytes and got %0d excess records", tag,
               cmd_beats[tag], cmd_length[tag], cmd_excess_records[tag]);
      errors++;
    end
    for (int unsigned s = 0; s < cmd_length[tag]; s += 512) begin
      block_owner.delete(host_address(tag, s) >> 9);
    end
    block_owner.delete(host_address(tag, 0) >> 9);
    block_owner.delete(host_address(tag, cmd_length[tag] - 1) >> 9);
    tag_in_use[tag] = 1'b0;
    walk_open[tag]  = 1'b0;
    commands_done++;
  endtask

  // Check one W beat against the head AW
  task automatic check_w_beat(input mbo_w_t w);
    mbo_ax_t aw;
    longint unsigned line;
    aw   = aw_queue[0];
    line = (aw.addr & ~64'd31) + 32 * longint'(w_beat_index);
    if (w_beat_index == 0) begin
      w_next_addr = aw.addr;
      w_bytes     = 0;
      w_tag       = block_owner.exists(aw.addr >> 9) ? block_owner[aw.addr>>9] : -1;
      if (w_tag < 0) begin
        $display("ERROR write at %h belongs to no command", aw.addr);
        errors++;
      end else if (int'(aw.fn) != int'(cmd_fn[w_tag])) begin
        $display("ERROR write for tag %0d carries fn %0d", w_tag, aw.fn);
        errors++;
      end
    end
    for (int k = 0; k < HBEAT_BYTES; k++) begin
      if (w.strb[k]) begin
        longint unsigned addr;
        longint s;
        addr = line + longint'(k);
        if (addr != w_next_addr) begin
          $display("ERROR write at %h: byte %h strobed, expected %h next", aw.addr, addr,
                   w_next_addr);
          errors++;
          w_next_addr = addr;
        end
        w_next_addr++;
        w_bytes++;
        if (w_tag >= 0) begin
          s = stream_offset(w_tag, addr);
          if (s < 0 || s >= longint'(cmd_length[w_tag])) begin
            $display("ERROR tag %0d write byte %h outside the command", w_tag, addr);
            errors++;
          end else if (byte_written[w_tag].exists(int'(s))) begin
            $display("ERROR tag %0d stream byte %0d written twice", w_tag, s);
            errors++;
          end else begin
            byte_written[w_tag][int'(s)] = 1'b1;
            cmd_written[w_tag]++;
            if (cmd_written[w_tag] == cmd_length[w_tag]) commands_written++;
            if (w.data[8*k+:8] != stream_byte(w_tag, int'(s))) begin
              $display("ERROR tag %0d stream byte %0d at %h: got %h want %h", w_tag, s, addr,
                       w.data[8*k+:8], stream_byte(w_tag, int'(s)));
              errors++;
            end
          end
        end
      end
    end
    if (w.last != (w_beat_index == int'(aw.len))) begin
      $display("ERROR WLAST %0d on beat %0d of a %0d-beat write", w.last, w_beat_index, aw.len + 1);
      errors++;
    end
    if (w_beat_index == int'(aw.len)) begin
      int id;
      int latency;
      id = int'(aw.id) - ID_WR_BASE;
      writes_seen++;
      if (w_tag >= 0) tag_writes[w_tag]++;
      if (w_tag >= 0 && aw.addr % 512 == 0 && aw.len == 15 && w_bytes == 512) begin
        tag_full_writes[w_tag]++;
      end
      if (aw.addr % 512 == 0 && aw.len == 15 && w_bytes == 512) full_writes++;
      latency = b_latency_min + int'(pick(b_latency_max - b_latency_min + 1));
      b_due[id].push_back(cycle + latency);
      b_tag[id].push_back(w_tag);
      b_bytes[id].push_back(w_bytes);
      b_fail[id].push_back(chance(b_error_percent));
      void'(aw_queue.pop_front());
      w_beat_index = 0;
    end else begin
      w_beat_index++;
    end
  endtask

  // Run the bench until every command has drained
  task automatic run_until_idle();
    int start;
    start = cycle;
    while (commands_done < commands_made || jobs.size() != 0 || job_current >= 0) begin
      step();
      if (cycle - start > TIMEOUT) begin
        $display("ERROR timeout with %0d of %0d commands done, %0d jobs waiting", commands_done,
                 commands_made, jobs.size());
        errors++;
        $fatal(1, "FAIL tb_mbo_wr_mover: timeout");
      end
    end
    repeat (600) step();
  endtask

  // Keep the source busy with up to max_active commands
  task automatic feed(input int unsigned commands, input bit rate);
    int start;
    start = commands_made;
    while (commands_made - start < commands) begin
      if ((limit_open ? commands_made - commands_sent : commands_made - commands_drained)
          < max_active) begin
        new_command(rate);
        if (!rate && closed_in_flight == 0 && chance(closed_percent)) new_closed_job();
      end
      step();
    end
  endtask

  // Advance every model by one cycle
  task automatic step();
    bit d2h_take;
    bit walk_take;
    bit aw_take;
    bit w_take;
    bit drain_take;
    bit err_take;
    bit derr_take;

    @(negedge clk);
    cycle++;

    if (drain_taken) cpl_wr_drain_valid = 1'b0;
    if (!u_wr_mover.u_req.req_err_in_ready) record_full_cycles++;

    // Count cycles with max_started tags part sent and a sent tag still unwritten
    if (slow_phase && tags_started == max_started && commands_sent > commands_written) begin
      crowded_cycles++;
    end

    // Count cycles with max_started tags part sent and a finished tag still waiting for its drain
    if (late_phase && tags_started == max_started && drain_queue.size() != 0) begin
      late_cycles++;
    end

    // Retire drained tags once their late records have had time to arrive
    if (retire_queue.size() != 0 && retire_due[0] <= cycle) begin
      retire_tag(retire_queue.pop_front());
      void'(retire_due.pop_front());
    end

    // Check the drain answer of the last edge
    if (wr_cpl_drain_done_valid) begin
      int unsigned tag;
      tag = int'(wr_cpl_drain_done.tag);
      if (tag >= TAGS || !drain_expected[tag]) begin
        $display("ERROR drain done for tag %0d without a drain", tag);
        errors++;
      end else begin
        if (cmd_acked[tag] != cmd_length[tag] || cmd_written[tag] != cmd_length[tag]) begin
          $display("ERROR drain done for tag %0d with %0d of %0d bytes written, %0d acknowledged",
                   tag, cmd_written[tag], cmd_length[tag], cmd_acked[tag]);
          errors++;
        end
        if (cmd_records_out[tag] != 0) begin
          $display("ERROR drain done for tag %0d before the port took its %0d records", tag,
                   cmd_records_out[tag]);
          errors++;
        end
        // Check that every record owed before the drain was sent
        if (cmd_records[tag] != cmd_failed[tag] ||
            (cmd_beats[tag] > (cmd_length[tag] + 31) / 32 && cmd_excess_records[tag] == 0)) begin
          $display("ERROR drain done for tag %0d with %0d of %0d write records and %0d excess records sent",
                   tag, cmd_records[tag], cmd_failed[tag], cmd_excess_records[tag]);
          errors++;
        end
        if (cmd_drain_waited[tag]) drains_behind_port++;
        drain_done_cycle[tag] = cycle;
        if (starve_phase && cmd_records[tag] != 0) begin
          int ready;
          ready = drain_accept_cycle[tag];
          if (last_b_cycle[tag] > ready) ready = last_b_cycle[tag];
          if (last_taken_cycle[tag] > ready) ready = last_taken_cycle[tag];
          starve_drains++;
          if (cycle - ready > starve_worst) begin
            starve_worst        = cycle - ready;
            starve_worst_tag    = int'(tag);
            starve_worst_passed = records_taken - ready_snapshot[tag];
          end
        end
        cmd_drain_waited[tag] = 1'b0;
        drain_expected[tag] = 1'b0;
        commands_drained++;
        retire_queue.push_back(tag);
        retire_due.push_back(cycle + 300);
      end
    end

    // Drive the D2H source
    if (!presenting) begin
      // Start no new tag while max_started tags have data left
      int unsigned allowed[$];
      foreach (jobs[i]) begin
        if (max_started == 0 || tags_started < max_started || cmd_sent_beats[jobs[i]] != 0) begin
          allowed.push_back(i);
        end
      end
      if (job_current < 0 && allowed.size() != 0) begin
        int unsigned index;
        index = allowed[pick(allowed.size())];
        job_current = int'(jobs[index]);
        jobs.delete(index);
        packet_left = 1 + pick(max_packet);
        if (packet_left > cmd_beats[job_current] - cmd_sent_beats[job_current]) begin
          packet_left = cmd_beats[job_current] - cmd_sent_beats[job_current];
        end
        if (last_tid >= 0 && last_tid != job_current) switches++;
        last_tid = job_current;
      end
      if (job_current >= 0 && !chance(gap_percent)) begin
        presenting = 1'b1;
        d2h_tid    = TAG_W'(job_current);
        d2h_tlast  = packet_left == 1;
        for (int k = 0; k < HBEAT_BYTES; k++) begin
          int unsigned s;
          s = 32 * cmd_sent_beats[job_current] + k;
          d2h_tdata[8*k+:8] = (s < cmd_length[job_current]) ? stream_byte(job_current, s) :
              8'($urandom);
        end
      end
    end
    d2h_tvalid = presenting;

    // Drive the walker
    walk_wr_req_ready = chance(walk_ready_percent);
    walk_wr_rsp_valid = 1'b0;
    if (walk_pipe.size() != 0 && walk_due[0] <= cycle) begin
      walk_wr_rsp_valid = 1'b1;
      walk_wr_rsp       = walk_pipe.pop_front();
      void'(walk_due.pop_front());
    end

    // Drive the host port
    hport_wr_aw_ready = chance(aw_ready_percent);
    hport_wr_w_ready  = chance(w_ready_percent);
    hport_wr_b_valid  = 1'b0;
    begin
      int ready_ids[$];
      for (int id = 0; id < WR_IDS; id++) begin
        if (b_due[id].size() != 0 && b_due[id][0] <= cycle) ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0) begin
        int id;
        int tag;
        id = ready_ids[pick(ready_ids.size())];
        tag = b_tag[id].pop_front();
        hport_wr_b_valid = 1'b1;
        hport_wr_b.id    = HID_W'(ID_WR_BASE + id);
        hport_wr_b.resp  = RESP_OKAY;
        if (b_fail[id].pop_front()) begin
          hport_wr_b.resp = RESP_SLVERR;
          failed_writes++;
          if (tag >= 0) cmd_failed[tag]++;
        end
        if (tag >= 0) begin
          last_b_cycle[tag]   = cycle;
          ready_snapshot[tag] = records_taken;
        end
        if (tag >= 0) cmd_acked[tag] += b_bytes[id].pop_front();
        else void'(b_bytes[id].pop_front());
        void'(b_due[id].pop_front());
      end
    end

    // Pulse the port's take of the oldest record
    // The delay is fixed so that the random stream, and with it every other phase, is unchanged.
    err_wr_taken_valid = 1'b0;
    if (!port_held && port_records.size() != 0 && port_due[0] <= cycle) begin
      err_wr_taken       = port_records.pop_front();
      err_wr_taken_valid = 1'b1;
      void'(port_due.pop_front());
      if (err_wr_taken.tag_valid && int'(err_wr_taken.tag) < TAGS) begin
        cmd_records_out[err_wr_taken.tag]--;
        records_taken++;
        last_taken_cycle[err_wr_taken.tag] = cycle;
        ready_snapshot[err_wr_taken.tag]   = records_taken;
        if (drain_expected[err_wr_taken.tag]) cmd_drain_waited[err_wr_taken.tag] = 1'b1;
      end
    end

    // Drive the drains and sinks
    if (!cpl_wr_drain_valid && drain_queue.size() != 0 && drain_due[0] <= cycle) begin
      cpl_wr_drain_valid = 1'b1;
      cpl_wr_drain.tag   = TAG_W'(drain_queue[0]);
    end
    cpl_wr_derr_ready = chance(err_ready_percent);
    err_wr_ready      = chance(err_ready_percent);

    // Apply the handshakes of the coming edge
    #1;
    d2h_take    = d2h_tvalid && d2h_tready;
    walk_take   = wr_walk_req_valid && walk_wr_req_ready;
    aw_take     = wr_hport_aw_valid && hport_wr_aw_ready;
    w_take      = wr_hport_w_valid && hport_wr_w_ready;
    drain_take  = cpl_wr_drain_valid && wr_cpl_drain_ready;
    drain_taken = drain_take;
    err_take    = wr_err_valid && err_wr_ready;
    derr_take   = wr_cpl_derr_valid && cpl_wr_derr_ready;

    // Count an eviction in the cycle its held part is written, which follows the walker answer
    if (u_wr_mover.evict) evictions++;

    // Check that a new tag takes an open context only once its old tag's beats are all queued
    if (u_wr_mover.buf_write) begin
      int c;
      c = int'(u_wr_mover.buf_write_ctx);
      if (u_wr_mover.ctx_state[c].valid &&
          u_wr_mover.ctx_state[c].tag != u_wr_mover.u_ctx.in_beat.tag &&
          (u_wr_mover.ctx_state[c].write != u_wr_mover.ctx_state[c].req ||
           u_wr_mover.ctx_state[c].hold_valid || u_wr_mover.ctx_walking[c])) begin
        $display("ERROR tag %0d written into context %0d of tag %0d with beats not yet queued",
                 u_wr_mover.u_ctx.in_beat.tag, c, u_wr_mover.ctx_state[c].tag);
        errors++;
      end
    end

    if (w_phase && w_take) begin
      if (w_beats == 0) w_first_cycle = cycle;
      w_last_cycle = cycle;
      w_beats++;
    end

    if (d2h_take) begin
      int unsigned tag;
      tag = job_current;
      presenting = 1'b0;
      beats_accepted++;
      if (cmd_sent_beats[tag] == 0) tags_started++;
      cmd_sent_beats[tag]++;
      if (cmd_sent_beats[tag] == cmd_beats[tag]) tags_started--;
      packet_left--;
      if (rate_phase) begin
        if (rate_beats == 0) rate_first_cycle = cycle;
        rate_last_cycle = cycle;
        rate_beats++;
      end
      if (cmd_sent_beats[tag] == cmd_beats[tag]) begin
        job_current = -1;
        if (cmd_length[tag] != 0) commands_sent++;
        if (cmd_length[tag] != 0) begin
          drain_queue.push_back(tag);
          drain_due.push_back(cycle + drain_delay_min +
                              (chance(50) ? 0 : int'(pick(drain_delay_max + 1))));
        end else begin
          closed_in_flight--;
        end
      end else if (packet_left == 0) begin
        jobs.push_back(tag);
        job_current = -1;
      end
    end

    if (walk_take) begin
      int due;
      due = cycle + 1 + int'(pick(walk_latency_max));
      if (wr_walk_req.max_bytes > CHUNK_W'(CHUNK_BYTES)) begin
        $display("ERROR chunk request for %0d bytes", wr_walk_req.max_bytes);
        errors++;
      end

      // Check that a zero-byte request comes from a context that holds a part of its tag
      if (wr_walk_req.max_bytes == 0) begin
        bit held;
        held = 1'b0;
        for (int c = 0; c < CONTEXTS; c++) begin
          if (u_wr_mover.ctx_state[c].valid && u_wr_mover.ctx_state[c].tag == wr_walk_req.tag &&
              u_wr_mover.ctx_state[c].hold_valid) begin
            held = 1'b1;
          end
        end
        if (!held) begin
          $display("ERROR zero-byte chunk request for tag %0d without a held part",
                   wr_walk_req.tag);
          errors++;
        end
        probes++;
      end
      walk_pipe.push_back(walk_chunk(int'(wr_walk_req.tag), int'(wr_walk_req.max_bytes)));
      walk_due.push_back(due);
    end

    if (aw_take) begin
      int id;
      id = int'(wr_hport_aw.id) - ID_WR_BASE;
      if (id < 0 || id >= WR_IDS) begin
        $display("ERROR write ID %0d", wr_hport_aw.id);
        errors++;
      end else begin
        aw_queue.push_back(wr_hport_aw);
      end
    end

    // Match W beats with their AW, which may come later
    if (w_take) w_queue.push_back(wr_hport_w);
    while (w_queue.size() != 0 && aw_queue.size() != 0) begin
      check_w_beat(w_queue.pop_front());
    end

    if (drain_take) begin
      int unsigned tag;
      tag = drain_queue.pop_front();
      void'(drain_due.pop_front());
      if (cmd_sent_beats[tag] == cmd_beats[tag] && walk_cursor[tag] != cmd_length[tag]) begin
        drain_at_once++;
      end
      drain_expected[tag] = 1'b1;
      drain_accept_cycle[tag] = cycle;
      ready_snapshot[tag]     = records_taken;
    end

    if (err_take) begin
      int tag;
      tag = int'(wr_err_record.tag);
      port_records.push_back(wr_err_record);
      port_due.push_back(cycle + PORT_DELAY);
      if (wr_err_record.tag_valid && tag < TAGS) cmd_records_out[tag]++;
      case (wr_err_record.code)
        ERR_DATA_WRITE: begin
          if (!wr_err_record.tag_valid || tag >= TAGS || !tag_in_use[tag] ||
              int'(wr_err_record.fn) != int'(cmd_fn[tag])) begin
            $display("ERROR bad write error record for tag %0d", tag);
            errors++;
          end else begin
            cmd_records[tag]++;
          end
        end
        ERR_D2H_EXCESS: begin
          if (!wr_err_record.tag_valid || tag >= TAGS || !tag_in_use[tag] ||
              cmd_beats[tag] <= (cmd_length[tag] + 31) / 32) begin
            $display("ERROR excess record for tag %0d without excess data", tag);
            errors++;
          end else begin
            cmd_excess_records[tag]++;
          end
        end
        ERR_D2H_CLOSED: begin
          int index;
          index = int'(wr_err_record.info) - CLOSED_TAG_BASE;
          if (close_phase && !wr_err_record.tag_valid && int'(wr_err_record.info) == CLOSE_TAG)
          begin
            close_records++;
          end else if (wr_err_record.tag_valid || index < 0 || index >= CLOSED_TAGS) begin
            $display("ERROR closed record for tag %0d", wr_err_record.info);
            errors++;
          end else begin
            closed_records[index]++;
          end
        end
        default: begin
          $display("ERROR unexpected record code %h", wr_err_record.code);
          errors++;
        end
      endcase
    end

    if (derr_take) begin
      int tag;
      tag = int'(wr_cpl_derr.tag);
      if (tag >= TAGS || !tag_in_use[tag] || wr_cpl_derr.kind != DERR_TRANSFER) begin
        $display("ERROR derr for tag %0d kind %0d", tag, wr_cpl_derr.kind);
        errors++;
      end else begin
        cmd_derrs[tag]++;
      end
    end
  endtask

  // Drain failed commands while other tags keep failing their writes
  // Half of the writes fail, so tags without a record keep retiring and the stream goes on.
  // Every drain of a command with a record is timed from its accept, its last write response
  // and the take of its last record, whichever comes last.
  // Run one round of commands and check its writes against the model
  // At least the model's full writes and exactly its write count, because a flush may merge
  // parts the model writes apart but never split a block the model writes whole.
  task automatic model_round(input string label, input int unsigned commands,
                             input string situation, input bit show_late);
    int full_before;
    int writes_before;
    int predicted_full_before;
    int predicted_before;
    int evictions_before;
    string late_text;
    full_before           = full_writes;
    writes_before         = writes_seen;
    predicted_full_before = predicted_full;
    predicted_before      = predicted_writes;
    evictions_before      = evictions;
    feed(commands, 1'b0);
    run_until_idle();
    late_text = show_late ? $sformatf(", %0d cycles with %0d tags part sent and a drain waiting",
                                      late_cycles, INTERLEAVE_TAGS) : "";
    $display("tb_mbo_wr_mover: %s, %0d writes, %0d full, model %0d writes, %0d full, %0d evictions%s",
             label, writes_seen - writes_before, full_writes - full_before,
             predicted_writes - predicted_before, predicted_full - predicted_full_before,
             evictions - evictions_before, late_text);
    if (full_writes - full_before < predicted_full - predicted_full_before ||
        writes_seen - writes_before != predicted_writes - predicted_before) begin
      $display("ERROR writes with %s do not match the model", situation);
      errors++;
    end
  endtask

  task automatic starve_case();
    int start;
    $display(
        "tb_mbo_wr_mover_hold: starve case, commands of 64 bytes for %0d cycles, %0d%% of writes failing",
        STARVE_CYCLES, STARVE_ERROR_PERCENT);
    max_active         = 8;
    max_packet         = 2;
    gap_percent        = 0;
    walk_ready_percent = 100;
    walk_latency_max   = 3;
    aw_ready_percent   = 100;
    w_ready_percent    = 100;
    b_latency_min      = 20;
    b_latency_max      = 40;
    b_error_percent    = STARVE_ERROR_PERCENT;
    excess_percent     = 0;
    closed_percent     = 0;
    drain_delay_min    = 0;
    drain_delay_max    = 0;
    err_ready_percent  = 30;
    length_min         = 64;
    length_max         = 64;
    limit_open         = 1'b1;
    starve_phase       = 1'b1;
    starve_drains      = 0;
    starve_worst       = 0;

    // Run the stream, then let every drain finish
    start = cycle;
    while (cycle - start < STARVE_CYCLES) begin
      if (commands_made - commands_sent < max_active &&
          commands_made - commands_done < STARVE_TAGS_MAX) begin
        new_command(1'b0);
      end
      step();
    end
    run_until_idle();
    starve_phase = 1'b0;

    $display(
        "tb_mbo_wr_mover_hold: %0d drains of commands with a record, longest wait %0d cycles on tag %0d, %0d records of other tags taken meanwhile",
        starve_drains, starve_worst, starve_worst_tag, starve_worst_passed);
    if (starve_drains < STARVE_DRAINS_MIN) begin
      $display("ERROR only %0d drains of commands with a record", starve_drains);
      errors++;
    end
    if (starve_worst > STARVE_DRAIN_LIMIT) begin
      $display(
          "ERROR drain of tag %0d answered %0d cycles after its accept, its write responses and the take of its records, behind %0d records of other tags",
          starve_worst_tag, starve_worst, starve_worst_passed);
      errors++;
    end
    limit_open      = 1'b0;
    length_max      = 0;
    b_error_percent = 0;
  endtask

  // Close a tag at the walker while its context holds a translated part
  // The disable of a function closes its tags for data and then waits only for host accesses
  // in flight. A part held in a context is none, so it must not be written after the close.
  // The part may give an ERR_D2H_CLOSED record, at most one per beat.
  task automatic close_case();
    int tag;
    int context_held;
    int held_index;
    int closed_at;
    int written_at;
    int probes_before;
    bit left_open;
    $display("tb_mbo_wr_mover_hold: close case, tag %0d closed with 64 bytes held", CLOSE_TAG);
    max_active         = 1;
    max_packet         = 2;
    gap_percent        = 0;
    walk_ready_percent = 100;
    walk_latency_max   = 3;
    aw_ready_percent   = 100;
    w_ready_percent    = 100;
    b_latency_min      = 20;
    b_latency_max      = 40;
    excess_percent     = 0;
    closed_percent     = 0;
    b_error_percent    = 0;
    err_ready_percent  = 100;
    length_min         = 1024;
    length_max         = 1024;
    drain_delay_min    = 100000;
    drain_delay_max    = 0;
    forced_tag         = CLOSE_TAG;
    new_command(1'b0);
    forced_tag = -1;
    tag        = CLOSE_TAG;

    // Move the command to the start of a block plus 64 bytes, so two beats stay in one block
    for (int unsigned s = 0; s < cmd_length[tag]; s += 512) begin
      block_owner.delete(host_address(tag, s) >> 9);
    end
    block_owner.delete(host_address(tag, 0) >> 9);
    block_owner.delete(host_address(tag, cmd_length[tag] - 1) >> 9);
    cmd_mps[tag]  = 0;
    cmd_prp1[tag] = (cmd_prp1[tag] & ~64'hfff) | 64'h40;
    if (!claim_blocks(tag)) begin
      $display("ERROR blocks of tag %0d taken", tag);
      errors++;
    end
    cmd_beats[tag] = 2;

    // Send the two beats and let the walker answer
    for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
      if (cmd_sent_beats[tag] == 2 && walk_cursor[tag] == 64 && walk_pipe.size() == 0) break;
      step();
    end
    repeat (20) step();
    context_held = 0;
    held_index   = 0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (u_wr_mover.ctx_state[c].valid && int'(u_wr_mover.ctx_state[c].tag) == tag &&
          u_wr_mover.ctx_state[c].hold_valid) begin
        context_held++;
        held_index = c;
      end
    end
    $display("tb_mbo_wr_mover_hold: %0d contexts of tag %0d hold a part, %0d writes so far",
             context_held, tag, tag_writes[tag]);
    if (context_held != 1 || tag_writes[tag] != 0 || aw_queue.size() != 0) begin
      $display("ERROR tag %0d did not reach a held part with no write in flight", tag);
      errors++;
    end

    // Close the tag and watch its writes
    walk_open[tag] = 1'b0;
    closed_at      = cycle;
    written_at     = -1;
    probes_before  = probes;
    close_phase    = 1'b1;
    close_records  = 0;
    repeat (CLOSE_WAIT) begin
      step();
      if (written_at < 0 && tag_writes[tag] != 0) written_at = cycle;
    end
    close_phase = 1'b0;
    $display("tb_mbo_wr_mover_hold: %0d writes of tag %0d in %0d cycles after its close",
             tag_writes[tag], tag, CLOSE_WAIT);
    if (tag_writes[tag] != 0) begin
      $display("ERROR tag %0d written %0d cycles after its close with nothing in flight", tag,
               written_at - closed_at);
      errors++;
    end

    // Check that the part was dropped on a closed answer and its ring released
    left_open = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (u_wr_mover.ctx_state[c].valid && int'(u_wr_mover.ctx_state[c].tag) == tag) begin
        left_open = 1'b1;
      end
    end
    $display(
        "tb_mbo_wr_mover_hold: %0d zero-byte requests, %0d closed records, context %0d used %0d beats",
        probes - probes_before, close_records, held_index, u_wr_mover.ctx_used[held_index]);
    if (probes == probes_before || close_records < 1 || close_records > 2) begin
      $display("ERROR tag %0d gave %0d zero-byte requests and %0d closed records after its close",
               tag, probes - probes_before, close_records);
      errors++;
    end
    if (left_open || u_wr_mover.ctx_used[held_index] != 0) begin
      $display("ERROR context %0d of tag %0d still open or its ring not released", held_index,
               tag);
      errors++;
    end
  endtask

  // Interleave a block-aligned tag that sends a packet only every 4,200 beats of another tag
  // Two tags interleave, so every write of the slow tag must be a full burst.
  task automatic slow_tag_case();
    int tag;
    int sent;
    int mark;
    int gaps;
    bit parked;
    $display(
        "tb_mbo_wr_mover_hold: slow tag case, tag %0d sends %0d bytes a packet at a time every %0d beats of 64 KiB commands",
        SLOW_TAG, SLOW_TAG_BYTES, SLOW_TAG_GAP);
    max_packet         = 16;
    gap_percent        = 0;
    walk_ready_percent = 100;
    walk_latency_max   = 3;
    aw_ready_percent   = 100;
    w_ready_percent    = 100;
    b_latency_min      = 20;
    b_latency_max      = 40;
    b_error_percent    = 0;
    excess_percent     = 0;
    closed_percent     = 0;
    drain_delay_min    = 0;
    drain_delay_max    = 0;
    err_ready_percent  = 100;
    rate_length        = 65536;
    length_min         = SLOW_TAG_BYTES;
    length_max         = SLOW_TAG_BYTES;
    forced_tag         = SLOW_TAG;
    new_command(1'b0);
    forced_tag = -1;
    tag        = SLOW_TAG;

    // Move the slow command to the start of a page
    for (int unsigned s = 0; s < cmd_length[tag]; s += 512) begin
      block_owner.delete(host_address(tag, s) >> 9);
    end
    block_owner.delete(host_address(tag, 0) >> 9);
    block_owner.delete(host_address(tag, cmd_length[tag] - 1) >> 9);
    cmd_mps[tag]  = 0;
    cmd_prp1[tag] = cmd_prp1[tag] & ~64'hfff;
    if (!claim_blocks(tag)) begin
      $display("ERROR blocks of tag %0d taken", tag);
      errors++;
    end

    // Keep one long command sending and let the slow tag in only after each gap
    sent   = 0;
    mark   = beats_accepted;
    gaps   = 0;
    parked = 1'b0;
    while (cmd_sent_beats[tag] < cmd_beats[tag]) begin
      if (commands_made - commands_sent < 2) new_command(1'b1);
      if (int'(cmd_sent_beats[tag]) != sent) begin
        sent = int'(cmd_sent_beats[tag]);
        mark = beats_accepted;
      end
      for (int i = 0; i < jobs.size(); i++) begin
        if (jobs[i] == tag && job_current != tag && beats_accepted - mark < SLOW_TAG_GAP) begin
          jobs.delete(i);
          parked = 1'b1;
          break;
        end
      end
      if (parked && beats_accepted - mark >= SLOW_TAG_GAP) begin
        jobs.push_back(tag);
        parked = 1'b0;
        gaps++;
      end
      step();
    end
    run_until_idle();

    $display(
        "tb_mbo_wr_mover_hold: slow tag %0d, %0d packets after a gap, %0d writes, %0d full, %0d of %0d bytes written",
        tag, gaps, tag_writes[tag], tag_full_writes[tag], cmd_written[tag], cmd_length[tag]);
    if (gaps < 3 || cmd_written[tag] != cmd_length[tag]) begin
      $display("ERROR slow tag %0d sent after only %0d gaps or was not written", tag, gaps);
      errors++;
    end
    if (tag_writes[tag] != SLOW_TAG_BYTES / 512 || tag_full_writes[tag] != SLOW_TAG_BYTES / 512) begin
      $display("ERROR slow tag %0d took %0d writes, %0d full, for %0d full blocks", tag,
               tag_writes[tag], tag_full_writes[tag], SLOW_TAG_BYTES / 512);
      errors++;
    end
    length_max = 0;
  endtask

  // Count the closed-tag jobs sent so far
  function automatic int closed_total();
    int total = 0;
    foreach (closed_jobs[i]) total += closed_jobs[i];
    return total;
  endfunction

  // Mix failing writes, excess beats and closed tags under a slow record port
  task automatic record_mix_case();
    int failed_before;
    int excess_before;
    int closed_before;
    failed_before = failed_writes;
    excess_before = excess_commands;
    closed_before = closed_total();
    $display("tb_mbo_wr_mover_hold: record mix case, failing writes and excess beats, port ready 25%%");
    max_active         = 24;
    max_packet         = 4;
    gap_percent        = 5;
    walk_ready_percent = 80;
    walk_latency_max   = 40;
    aw_ready_percent   = 80;
    w_ready_percent    = 80;
    b_latency_min      = 5;
    b_latency_max      = 120;
    b_error_percent    = 30;
    excess_percent     = 50;
    closed_percent     = 20;
    drain_delay_min    = 0;
    drain_delay_max    = 3;
    err_ready_percent  = 25;
    length_min         = 32;
    length_max         = 1024;
    feed(1500, 1'b0);
    run_until_idle();
    $display("tb_mbo_wr_mover_hold: record mix done, %0d commands, %0d failed writes, %0d excess commands, %0d errors",
             commands_done, failed_writes, excess_commands, errors);
    length_max = 0;

    // Check that the mix reached failing writes, excess beats and closed tags
    if (failed_writes - failed_before < 100 || excess_commands - excess_before < 100 ||
        closed_total() - closed_before < 20) begin
      $display("ERROR record mix reached %0d failed writes, %0d excess commands, %0d closed jobs",
               failed_writes - failed_before, excess_commands - excess_before,
               closed_total() - closed_before);
      errors++;
    end
  endtask

  // Report whether a tag still has an open context
  function automatic bit tag_open(input int tag);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (u_wr_mover.ctx_state[c].valid && int'(u_wr_mover.ctx_state[c].tag) == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Move a command to a block start plus an offset
  task automatic place_command(input int tag, input longint unsigned offset);
    for (int unsigned s = 0; s < cmd_length[tag]; s += 512) begin
      block_owner.delete(host_address(tag, s) >> 9);
    end
    block_owner.delete(host_address(tag, 0) >> 9);
    block_owner.delete(host_address(tag, cmd_length[tag] - 1) >> 9);
    cmd_mps[tag]  = 0;
    cmd_prp1[tag] = (cmd_prp1[tag] & ~64'hfff) | offset;
    if (!claim_blocks(tag)) begin
      $display("ERROR blocks of tag %0d taken", tag);
      errors++;
    end
  endtask

  // Hold a part of a slow tag, then of a tag closed for data, then stream 30 and 31 other tags
  // Only the slow tag and the streaming tags have data left, at most 32 of them.
  task automatic closed_hold_case();
    int slow;
    int closed;
    int evictions_before;
    int start;
    int closed_index;
    $display("tb_mbo_wr_mover_hold: closed hold case, tag %0d held and closed, slow tag %0d held",
             CLOSE_TAG, SLOW_TAG);
    max_active         = 1;
    max_packet         = 2;
    gap_percent        = 0;
    walk_ready_percent = 100;
    walk_latency_max   = 3;
    aw_ready_percent   = 100;
    w_ready_percent    = 100;
    b_latency_min      = 20;
    b_latency_max      = 40;
    excess_percent     = 0;
    closed_percent     = 0;
    b_error_percent    = 0;
    err_ready_percent  = 100;
    drain_delay_min    = 0;
    drain_delay_max    = 0;
    slow               = SLOW_TAG;
    closed             = CLOSE_TAG;

    // Send one packet of the slow tag and park it
    length_min = SLOW_TAG_BYTES;
    length_max = SLOW_TAG_BYTES;
    forced_tag = slow;
    new_command(1'b0);
    forced_tag = -1;
    place_command(slow, 64'h0);
    while (cmd_sent_beats[slow] == 0 || job_current == slow) step();
    foreach (jobs[i]) if (jobs[i] == slow) begin
      jobs.delete(i);
      break;
    end
    repeat (40) step();

    // Send two beats of the closed tag, let them be held, then close it
    if (!$test$plusargs("NO_CLOSED")) begin
    length_min = 1024;
    length_max = 1024;
    forced_tag = closed;
    new_command(1'b0);
    forced_tag = -1;
    place_command(closed, 64'h40);
    cmd_beats[closed] = 2;
    while (cmd_sent_beats[closed] != 2) step();
    closed_index = -1;
    foreach (drain_queue[i]) if (drain_queue[i] == closed) closed_index = i;
    if (closed_index >= 0) begin
      drain_queue.delete(closed_index);
      drain_due.delete(closed_index);
    end
    repeat (40) step();
    walk_open[closed] = 1'b0;
    close_phase       = 1'b1;
    close_records     = 0;
    end
    $display("tb_mbo_wr_mover_hold: slow tag %0d sent %0d beats, open %0d, closed tag %0d open %0d",
             slow, cmd_sent_beats[slow], tag_open(slow), closed, tag_open(closed));
    if (!tag_open(slow) || (!$test$plusargs("NO_CLOSED") && !tag_open(closed))) begin
      $display("ERROR closed hold case did not reach a held slow tag and a held closed tag");
      errors++;
    end

    // Stream 30 other tags of 16 KiB commands for 6000 cycles
    rate_length      = 16384;
    max_packet       = 4;
    limit_open       = 1'b1;
    evictions_before = evictions;
    start            = cycle;
    while (cycle - start < 6000) begin
      if (commands_made - commands_sent < 31) new_command(1'b1);
      step();
    end
    $display("tb_mbo_wr_mover_hold: %0d cycles of 30 tags, slow tag open %0d, closed tag open %0d, %0d evictions",
             cycle - start, tag_open(slow), tag_open(closed), evictions - evictions_before);

    // Stream 31 tags, so 32 have data left
    evictions_before = evictions;
    start            = cycle;
    while (cycle - start < 3000) begin
      if (commands_made - commands_sent < 32) new_command(1'b1);
      step();
    end
    $display("tb_mbo_wr_mover_hold: %0d cycles of 31 tags, slow tag open %0d, closed tag open %0d, %0d evictions",
             cycle - start, tag_open(slow), tag_open(closed), evictions - evictions_before);
    if (!$test$plusargs("NO_CLOSED") && tag_open(closed)) begin
      $display("ERROR closed tag %0d still holds a context with 32 tags sending", closed);
      errors++;
    end

    // Finish the slow tag and drain the closed one
    // A disable leaves the closed tag's bytes unwritten, so the model owes none of them.
    jobs.push_back(slow);
    if (!$test$plusargs("NO_CLOSED")) begin
      cmd_written[closed] = cmd_length[closed];
      cmd_acked[closed]   = cmd_length[closed];
      drain_queue.push_back(closed);
      drain_due.push_back(cycle);
    end
    close_phase = 1'b1;
    run_until_idle();
    close_phase = 1'b0;
    limit_open = 1'b0;
    length_max = 0;

    // Check that the closed tag's part was dropped with one closed record
    if (!$test$plusargs("NO_CLOSED") && (close_records < 1 || close_records > 2)) begin
      $display("ERROR closed tag %0d gave %0d closed records", closed, close_records);
      errors++;
    end
    $display("tb_mbo_wr_mover_hold: slow tag %0d, %0d writes, %0d full, %0d of %0d bytes written",
             slow, tag_writes[slow], tag_full_writes[slow], cmd_written[slow], cmd_length[slow]);
    if (tag_writes[slow] != SLOW_TAG_BYTES / 512 || tag_full_writes[slow] != SLOW_TAG_BYTES / 512) begin
      $display("ERROR slow tag %0d took %0d writes, %0d full, with at most 32 tags sending",
               slow, tag_writes[slow], tag_full_writes[slow]);
      errors++;
    end
  endtask

  // Send one-beat packets for random tags of 96 commands of 1 KiB, all made before the stream
  // Each packet goes to a tag picked among those with data left, so about two packets in three
  // find no context of their tag. The rate counts only a window in which at least 95 tags
  // have data left.
  task automatic evict_rate_case();
    int case_tags[$];
    int beats_before;
    int evictions_before;
    int writes_before;
    int ids_full;
    int fewest_left;
    int left;
    real rate;
    $display(
        "tb_mbo_wr_mover_hold: eviction rate case, %0d commands of %0d bytes, one-beat packets, B latency %0d to %0d",
        EVICT_TAGS, EVICT_BYTES, SLOW_LATENCY_MIN, SLOW_LATENCY_MAX);
    max_active         = EVICT_TAGS;
    max_packet         = 1;
    gap_percent        = 0;
    walk_ready_percent = 100;
    walk_latency_max   = EVICT_WALK_LATENCY;
    aw_ready_percent   = 100;
    w_ready_percent    = 100;
    b_latency_min      = SLOW_LATENCY_MIN;
    b_latency_max      = SLOW_LATENCY_MAX;
    b_error_percent    = 0;
    excess_percent     = 0;
    closed_percent     = 0;
    drain_delay_min    = 0;
    drain_delay_max    = 3;
    err_ready_percent  = 100;
    length_min         = EVICT_BYTES;
    length_max         = EVICT_BYTES;

    // Make every command before the first beat
    for (int i = 0; i < EVICT_TAGS; i++) begin
      new_command(1'b0);
      case_tags.push_back(int'(jobs[$]));
    end
    repeat (EVICT_WARMUP) step();

    // Count the beats taken in the window
    beats_before     = beats_accepted;
    evictions_before = evictions;
    writes_before    = writes_seen;
    ids_full         = 0;
    fewest_left      = EVICT_TAGS;
    repeat (EVICT_WINDOW) begin
      step();
      if (!u_wr_mover.id_available) ids_full++;
      left = 0;
      foreach (case_tags[i]) if (cmd_sent_beats[case_tags[i]] < cmd_beats[case_tags[i]]) left++;
      if (left < fewest_left) fewest_left = left;
    end
    rate = real'(beats_accepted - beats_before) / real'(EVICT_WINDOW);
    $display(
        "tb_mbo_wr_mover_hold: D2H input %0.4f beats a cycle (%0d beats in %0d cycles), at least %0d tags with data left, %0d evictions, %0d writes, every write ID busy in %0d cycles",
        rate, beats_accepted - beats_before, EVICT_WINDOW, fewest_left,
        evictions - evictions_before, writes_seen - writes_before, ids_full);
    if (fewest_left < EVICT_LEFT_MIN) begin
      $display("ERROR only %0d tags had data left in the window", fewest_left);
      errors++;
    end
    if (rate < EVICT_RATE_MIN) begin
      $display("ERROR D2H input below %0.3f beats a cycle", EVICT_RATE_MIN);
      errors++;
    end

    // Send the rest and check every byte
    run_until_idle();
    $display("tb_mbo_wr_mover_hold: eviction rate case done, %0d commands, %0d errors",
             commands_done, errors);
    length_max = 0;
  endtask

  // Run the case named by +CASE, or every case without it
  task automatic hold_cases();
    string name;
    if (!$value$plusargs("CASE=%s", name)) name = "all";
    $display("tb_mbo_wr_mover_hold: case %s", name);
    case (name)
      "close_held_part": close_case();
      "drain_starve":    starve_case();
      "slow_tag":        slow_tag_case();
      "record_mix":      record_mix_case();
      "closed_hold":     closed_hold_case();
      "evict_rate":      evict_rate_case();
      "all": begin
        starve_case();
        slow_tag_case();
        close_case();
        record_mix_case();
        closed_hold_case();
        evict_rate_case();
      end
      default: begin
        $display("ERROR unknown case %s", name);
        errors++;
      end
    endcase
  endtask

  initial begin
    int  seed;
    int  full_before;
    int  writes_before;
    real full_fraction;
    real predicted_fraction;
    real busy;
    real spread_busy;
    int  predicted_full_before;
    int  predicted_before;
    real interleave_full;
    real interleave_d2h_busy;
    real w_busy;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_wr_mover: seed %0d, %0d contexts", seed, CONTEXTS);

    rst_n              = 1'b0;
    d2h_tvalid         = 1'b0;
    d2h_tdata          = '0;
    d2h_tlast          = 1'b0;
    d2h_tid            = '0;
    walk_wr_req_ready  = 1'b0;
    walk_wr_rsp_valid  = 1'b0;
    walk_wr_rsp        = '0;
    hport_wr_aw_ready  = 1'b0;
    hport_wr_w_ready   = 1'b0;
    hport_wr_b_valid   = 1'b0;
    hport_wr_b         = '0;
    cpl_wr_drain_valid = 1'b0;
    cpl_wr_drain       = '0;
    cpl_wr_derr_ready  = 1'b0;
    err_wr_ready       = 1'b0;
    err_wr_taken_valid = 1'b0;
    err_wr_taken       = '0;
    port_held          = 1'b0;
    job_current        = -1;
    last_tid           = -1;
    forced_tag         = -1;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    if (HOLD_CASES) begin
      hold_cases();
      if (errors != 0) begin
        $fatal(1, "FAIL tb_mbo_wr_mover_hold: %0d errors", errors);
      end
      $display("PASS tb_mbo_wr_mover_hold");
      $finish;
    end

    // Interleave up to as many tags as there are contexts
    $display("tb_mbo_wr_mover: random phase, %0d commands, up to %0d tags at once",
             RANDOM_COMMANDS, CONTEXTS);
    max_active         = CONTEXTS - 2;
    max_packet         = 12;
    gap_percent        = 10;
    walk_ready_percent = 70;
    walk_latency_max   = 6;
    aw_ready_percent   = 60;
    w_ready_percent    = 70;
    b_latency_min      = 5;
    b_latency_max      = 400;
    b_error_percent    = 2;
    excess_percent     = 6;
    closed_percent     = 4;
    drain_delay_max    = 6;
    err_ready_percent  = 60;
    feed(RANDOM_COMMANDS, 1'b0);
    run_until_idle();
    full_fraction      = real'(full_writes) / real'(writes_seen);
    predicted_fraction = real'(predicted_full) / real'(predicted_writes);
    $display(
        "tb_mbo_wr_mover: %0d commands, %0d writes, %0d full (%0.2f%%), model %0d writes, %0d full (%0.2f%%)",
        commands_done, writes_seen, full_writes, 100.0 * full_fraction, predicted_writes,
        predicted_full, 100.0 * predicted_fraction);
    if (full_writes < predicted_full || writes_seen != predicted_writes) begin
      $display("ERROR full-size writes below the model");
      errors++;
    end
    $display("tb_mbo_wr_mover: %0d evictions in the random phase", evictions);
    $display(
        "tb_mbo_wr_mover: %0d tag switches, %0d excess commands, %0d failed writes, %0d drains at the last beat, %0d errors",
        switches, excess_commands, failed_writes, drain_at_once, errors);

    // Leave a short stretch on a closed tag, then open a command on that tag
    $display("tb_mbo_wr_mover: stale phase, 4 beats on closed tag %0d before its reuse",
             CLOSED_TAG_BASE);
    closed_percent                  = 0;
    max_active                      = 4;
    cmd_serial[CLOSED_TAG_BASE]     = 0;
    cmd_length[CLOSED_TAG_BASE]     = 0;
    cmd_beats[CLOSED_TAG_BASE]      = 4;
    cmd_sent_beats[CLOSED_TAG_BASE] = 0;
    closed_jobs[0]++;
    closed_in_flight++;
    jobs.push_back(CLOSED_TAG_BASE);
    stale_mark = -1;
    while (stale_mark < 0 || beats_accepted - stale_mark < STALE_BEATS) begin
      feed(1, 1'b0);
      if (stale_mark < 0 && cmd_sent_beats[CLOSED_TAG_BASE] == cmd_beats[CLOSED_TAG_BASE]) begin
        stale_mark = beats_accepted;
      end
    end
    forced_tag = CLOSED_TAG_BASE;
    feed(1, 1'b0);
    forced_tag = -1;
    feed(8, 1'b0);
    run_until_idle();
    if (closed_records[0] == 0) begin
      $display("ERROR the stale stretch on tag %0d gave no record", CLOSED_TAG_BASE);
      errors++;
    end
    $display("tb_mbo_wr_mover: stale phase done, %0d errors", errors);
    closed_percent = 4;

    // Interleave more tags than contexts
    $display("tb_mbo_wr_mover: eviction phase, %0d commands, up to %0d tags at once",
             EVICT_COMMANDS, CONTEXTS + 6);
    full_before   = full_writes;
    writes_before = writes_seen;
    max_active    = CONTEXTS + 6;
    max_packet    = 6;
    feed(EVICT_COMMANDS, 1'b0);
    run_until_idle();
    $display("tb_mbo_wr_mover: %0d writes, %0d full (%0.2f%%), %0d evictions, %0d errors",
             writes_seen - writes_before, full_writes - full_before,
             100.0 * real'(full_writes - full_before) / real'(writes_seen - writes_before),
             evictions, errors);

    // Measure the stream rate with slow write responses
    $display("tb_mbo_wr_mover: rate phase, %0d commands of 64 KiB on 8 tags, B latency %0d",
             RATE_COMMANDS, RATE_LATENCY);
    full_before        = full_writes;
    writes_before      = writes_seen;
    max_active         = 8;
    max_packet         = 16;
    gap_percent        = 0;
    walk_ready_percent = 100;
    walk_latency_max   = 3;
    aw_ready_percent   = 100;
    w_ready_percent    = 100;
    b_latency_min      = RATE_LATENCY;
    b_latency_max      = RATE_LATENCY;
    b_error_percent    = 0;
    drain_delay_max    = 2;
    err_ready_percent  = 100;
    rate_length        = 65536;
    rate_phase         = 1'b1;
    feed(RATE_COMMANDS, 1'b1);
    run_until_idle();
    rate_phase = 1'b0;
    busy = real'(rate_beats) / real'(rate_last_cycle - rate_first_cycle + 1);
    $display("tb_mbo_wr_mover: D2H busy %0.2f%% (%0d beats in %0d cycles), %0d writes, %0d full",
             100.0 * busy, rate_beats, rate_last_cycle - rate_first_cycle + 1,
             writes_seen - writes_before, full_writes - full_before);

    // Measure the stream rate with long packets spread over many tags
    $display(
        "tb_mbo_wr_mover: spread phase, %0d commands of 4 KiB on up to %0d tags, packets up to 128 beats",
        SPREAD_COMMANDS, SPREAD_TAGS);
    full_before      = full_writes;
    writes_before    = writes_seen;
    max_active       = SPREAD_TAGS;
    max_packet       = 128;
    walk_latency_max = 10;
    rate_length      = SPREAD_BYTES;
    rate_beats       = 0;
    rate_phase       = 1'b1;
    feed(SPREAD_COMMANDS, 1'b1);
    run_until_idle();
    rate_phase  = 1'b0;
    spread_busy = real'(rate_beats) / real'(rate_last_cycle - rate_first_cycle + 1);
    $display(
        "tb_mbo_wr_mover: D2H busy %0.2f%% (%0d beats in %0d cycles), %0d writes, %0d evictions",
        100.0 * spread_busy, rate_beats, rate_last_cycle - rate_first_cycle + 1,
        writes_seen - writes_before, evictions);

    // Interleave short packets over one tag per context
    $display(
        "tb_mbo_wr_mover: interleave phase, %0d commands of %0d KiB on %0d tags, packets up to 4 beats, B latency %0d",
        INTERLEAVE_COMMANDS, INTERLEAVE_BYTES / 1024, INTERLEAVE_TAGS, RATE_LATENCY);
    full_before           = full_writes;
    writes_before         = writes_seen;
    predicted_full_before = predicted_full;
    predicted_before      = predicted_writes;
    max_active            = INTERLEAVE_TAGS;
    max_packet            = 4;
    walk_latency_max      = 10;
    rate_length           = INTERLEAVE_BYTES;
    rate_beats            = 0;
    rate_phase            = 1'b1;
    w_phase               = 1'b1;
    feed(INTERLEAVE_COMMANDS, 1'b1);
    run_until_idle();
    rate_phase = 1'b0;
    w_phase = 1'b0;
    interleave_d2h_busy = real'(rate_beats) / real'(rate_last_cycle - rate_first_cycle + 1);
    w_busy = real'(w_beats) / real'(w_last_cycle - w_first_cycle + 1);
    interleave_full = real'(full_writes - full_before) / real'(writes_seen - writes_before);
    $display(
        "tb_mbo_wr_mover: %0d writes, %0d full (%0.2f%%), model %0d writes, %0d full, W busy %0.2f%%, D2H busy %0.2f%%",
        writes_seen - writes_before, full_writes - full_before, 100.0 * interleave_full,
        predicted_writes - predicted_before, predicted_full - predicted_full_before,
        100.0 * w_busy, 100.0 * interleave_d2h_busy);
    if (full_writes - full_before < predicted_full - predicted_full_before ||
        writes_seen - writes_before != predicted_writes - predicted_before) begin
      $display("ERROR interleaved writes do not match the model");
      errors++;
    end
    if (w_busy < W_BUSY_MIN) begin
      $display("ERROR W busy with interleaved packets below %0.0f%%", 100.0 * W_BUSY_MIN);
      errors++;
    end

    // Start a new tag as soon as another has sent its last beat
    // At most one tag per context has data still to send, so a tag whose last beat is in can
    // leave its context to a new tag and every write must still be a full burst.
    $display(
        "tb_mbo_wr_mover: open phase, %0d rounds of %0d commands of 1 to 12 KiB, up to %0d tags sending",
        OPEN_ROUNDS, OPEN_COMMANDS, INTERLEAVE_TAGS);
    max_active         = INTERLEAVE_TAGS;
    max_packet         = 4;
    gap_percent        = 10;
    walk_ready_percent = 100;
    walk_latency_max   = 40;
    aw_ready_percent   = 90;
    w_ready_percent    = 95;
    b_latency_min      = 20;
    b_latency_max      = 200;
    excess_percent     = 0;
    closed_percent     = 0;
    drain_delay_max    = 6;
    length_min         = OPEN_BYTES_MIN;
    length_max         = OPEN_BYTES_MAX;
    limit_open         = 1'b1;
    for (int round = 0; round < OPEN_ROUNDS; round++) begin
      model_round($sformatf("open round %0d", round), OPEN_COMMANDS,
                  $sformatf("at most %0d tags sending", INTERLEAVE_TAGS), 1'b0);
    end

    // Repeat the open rounds with short commands and write responses after about 460 cycles
    // Many sent tags then wait for their write responses while the other tags keep every
    // context busy, and a new tag starts as soon as one of 32 has sent its last beat.
    $display(
        "tb_mbo_wr_mover: slow open phase, %0d rounds of %0d commands of %0d to %0d bytes, up to %0d tags part sent, B latency %0d to %0d",
        SLOW_ROUNDS, SLOW_COMMANDS, SLOW_BYTES_MIN, SLOW_BYTES_MAX, INTERLEAVE_TAGS,
        SLOW_LATENCY_MIN, SLOW_LATENCY_MAX);
    b_latency_min  = SLOW_LATENCY_MIN;
    b_latency_max  = SLOW_LATENCY_MAX;
    max_active     = INTERLEAVE_TAGS + 4;
    max_started    = INTERLEAVE_TAGS;
    gap_percent    = 0;
    length_min     = SLOW_BYTES_MIN;
    length_max     = SLOW_BYTES_MAX;
    crowded_cycles = 0;
    slow_phase     = 1'b1;
    for (int round = 0; round < SLOW_ROUNDS; round++) begin
      model_round($sformatf("slow open round %0d", round), SLOW_COMMANDS,
                  "slow write responses", 1'b0);
    end
    slow_phase  = 1'b0;
    max_started = 0;
    $display("tb_mbo_wr_mover: %0d cycles with %0d tags part sent and a sent tag unwritten",
             crowded_cycles, INTERLEAVE_TAGS);
    if (crowded_cycles < SLOW_CROWDED_MIN) begin
      $display("ERROR slow open phase reached that state in fewer than %0d cycles",
               SLOW_CROWDED_MIN);
      errors++;
    end

    // Repeat one slow open round with every drain held back for 2,000 cycles
    // A finished tag must then free its context on its own, because its drain comes long
    // after the next tag has started.
    $display(
        "tb_mbo_wr_mover: late drain phase, %0d commands, up to %0d tags part sent, drains after %0d cycles",
        SLOW_COMMANDS, INTERLEAVE_TAGS, LATE_DRAIN_DELAY);
    max_started     = INTERLEAVE_TAGS;
    drain_delay_min = LATE_DRAIN_DELAY;
    late_cycles     = 0;
    late_phase      = 1'b1;
    model_round("late drain round", SLOW_COMMANDS, "late drains", 1'b1);
    if (late_cycles < LATE_WAITING_MIN) begin
      $display("ERROR late drain phase reached that state in fewer than %0d cycles",
               LATE_WAITING_MIN);
      errors++;
    end
    late_phase      = 1'b0;
    max_started     = 0;
    drain_delay_min = 0;
    limit_open = 1'b0;
    length_max = 0;

    // Hold the error port across failed and excess writes, so their drains must wait
    $display("tb_mbo_wr_mover: held port phase, %0d commands with errors, port held %0d cycles",
             PORT_COMMANDS, PORT_HOLD_CYCLES);
    begin
      int waited_before;
      int drained_before;
      waited_before   = drains_behind_port;
      b_error_percent = 40;
      excess_percent  = 50;
      closed_percent  = 0;
      max_active      = PORT_COMMANDS;
      port_held       = 1'b1;
      feed(PORT_COMMANDS, 1'b0);
      repeat (PORT_HOLD_CYCLES) step();
      drained_before = commands_drained;
      port_held = 1'b0;
      run_until_idle();
      $display(
          "tb_mbo_wr_mover: held port phase done, %0d drains waited for their records, %0d answered after the hold, %0d errors",
          drains_behind_port - waited_before, commands_drained - drained_before, errors);
      if (drains_behind_port - waited_before < PORT_COMMANDS / 2) begin
        $display("ERROR only %0d of %0d drains waited behind the held port",
                 drains_behind_port - waited_before, PORT_COMMANDS);
        errors++;
      end
    end

    // Close the record port while closed tags and excess commands send data
    // Each chunk answer of a closed tag gives a record, and several closed tags send at once, so
    // the chunk requests must stop while the queued records and the answers owed fill the queue.
    $display("tb_mbo_wr_mover: closed record port phase, %0d excess commands and %0d closed tags, port closed %0d cycles",
             RECORD_COMMANDS, RECORD_CLOSED_JOBS, RECORD_HOLD_CYCLES);
    begin
      int record_full_before;
      record_full_before = record_full_cycles;
      b_error_percent   = 0;
      excess_percent    = 100;
      closed_percent    = 0;
      walk_latency_max  = 40;
      err_ready_percent = 0;
      max_active        = RECORD_COMMANDS;
      for (int j = 0; j < RECORD_CLOSED_JOBS; j++) begin
        new_closed_job();
      end
      feed(RECORD_COMMANDS, 1'b0);
      repeat (RECORD_HOLD_CYCLES) step();
      err_ready_percent = 100;
      run_until_idle();
      $display("tb_mbo_wr_mover: closed record port phase done, record queue full for %0d cycles, %0d errors",
               record_full_cycles - record_full_before, errors);
      if (record_full_cycles == record_full_before) begin
        $display("ERROR the record queue never filled while the record port was closed");
        errors++;
      end
    end

    // Require coverage and rate
    $display(
        "tb_mbo_wr_mover: PRP1 dword offsets %0d %0d %0d %0d %0d %0d %0d %0d, %0d mid-beat ends",
        offset_seen[0], offset_seen[1], offset_seen[2], offset_seen[3], offset_seen[4],
        offset_seen[5], offset_seen[6], offset_seen[7], mid_beat_endings);
    for (int i = 0; i < 8; i++) begin
      if (offset_seen[i] < 20) begin
        $display("ERROR dword offset %0d seen %0d times", i, offset_seen[i]);
        errors++;
      end
    end
    for (int i = 0; i < CLOSED_TAGS; i++) begin
      if (closed_jobs[i] != 0 && closed_records[i] == 0) begin
        $display("ERROR D2H data on closed tag %0d gave no record", CLOSED_TAG_BASE + i);
        errors++;
      end
    end
    $display("tb_mbo_wr_mover: %0d zero-byte requests before a held part went out alone", probes);
    if (mid_beat_endings < 100 || switches < 5000 || excess_commands < 20 || failed_writes < 20 ||
        drain_at_once < 50 || probes < 20) begin
      $display("ERROR coverage target missed");
      errors++;
    end
    if (busy < 0.95) begin
      $display("ERROR D2H busy below 95%%");
      errors++;
    end
    if (spread_busy < SPREAD_BUSY_MIN) begin
      $display("ERROR D2H busy over many tags below %0.0f%%", 100.0 * SPREAD_BUSY_MIN);
      errors++;
    end

    if (errors != 0) begin
      $fatal(1, "FAIL tb_mbo_wr_mover: %0d errors", errors);
    end
    $display("PASS tb_mbo_wr_mover");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Check the registered eviction settle against the contexts of its cycle
  // The context block sets evict_ready a cycle ahead, so decode the settle again from the
  // present registers and fail on a ready that they do not bear out.
  always @(posedge clk) begin
    if (rst_n && u_wr_mover.evict_ready &&
        !(u_wr_mover.u_ctx.evict_open && u_wr_mover.u_ctx.victim_ready &&
          (u_wr_mover.u_ctx.ctx_work & ~u_wr_mover.u_ctx.victim_mark) == '0)) begin
      $display("ERROR evict_ready in cycle %0d while the contexts have not settled", cycle);
      errors++;
    end
  end

endmodule
