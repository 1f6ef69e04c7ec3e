// Host read mover unit testbench

module tb_mbo_rd_mover
  import mbo_pkg::*;
  import tb_mbo_mover_pkg::*;
#(
    parameter int NUM_TAGS  = num_tags_of(PF_FUNCS),
    parameter int NUM_SLOTS = ID_RD_NUM
);

  // Waive unused bits for the whole bench. Model variables are plain ints wider than the
  // fields they feed.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int NUM_FUNCS = PF_FUNCS;
  localparam int TAGS = NUM_TAGS;
  localparam int IO_POOL = (TAGS < IO_TAGS) ? TAGS : IO_TAGS;
  localparam int ADMIN_POOL = TAGS - IO_POOL;
  localparam int SLOTS = NUM_SLOTS;
  localparam int LONG_TAG = 17;
  localparam int CUT_TAG = 5;
  localparam int SPLIT_TAG = 40;
  localparam int SPLIT_COMMANDS = 16;
  localparam int RANDOM_COMMANDS = 700;
  localparam int SPEED_COMMANDS = 24;
  localparam int SPEED_LATENCY = 460;
  localparam int WINDOW_COMMANDS = 24;
  localparam int WINDOW_LATENCY = 80;
  localparam int DRAIN_COMMANDS = 32;
  localparam int MAX_IN_FLIGHT = 96;
  localparam int HELD_STALL_CYCLES = 20;
  localparam int HELD_WAIT_CYCLES = 300;
  localparam int PORT_COMMANDS = 8;
  localparam int PORT_HOLD_CYCLES = 3000;
  localparam int TIMEOUT = 200000;

  logic                           clk;
  logic                           rst_n;
  logic                           parse_rd_release_valid;
  logic                           rd_parse_release_ready;
  mbo_h2d_release_t               parse_rd_release;
  logic                           rd_walk_req_valid;
  logic                           walk_rd_req_ready;
  mbo_chunk_req_t                 rd_walk_req;
  logic                           walk_rd_rsp_valid;
  mbo_chunk_rsp_t                 walk_rd_rsp;
  logic                           rd_hport_ar_valid;
  logic                           hport_rd_ar_ready;
  mbo_ax_t                        rd_hport_ar;
  logic                           hport_rd_r_valid;
  mbo_r_t                         hport_rd_r;
  logic           [ ID_RD_NUM-1:0] rd_hport_id_stopped;
  logic                           h2d_tvalid;
  logic                           h2d_tready;
  logic             [HDATA_W-1:0] h2d_tdata;
  logic             [HSTRB_W-1:0] h2d_tkeep;
  logic                           h2d_tlast;
  logic             [  TAG_W-1:0] h2d_tid;
  logic                           h2d_tuser;
  logic                           cpl_rd_close_valid;
  logic                           rd_cpl_close_ready;
  mbo_tag_t                       cpl_rd_close;
  logic                           rd_cpl_close_done_valid;
  mbo_tag_t                       rd_cpl_close_done;
  logic                           cpl_rd_stop_valid;
  mbo_tag_t                       cpl_rd_stop;
  logic                           rd_cpl_derr_valid;
  logic                           cpl_rd_derr_ready;
  mbo_data_err_t                  rd_cpl_derr;
  logic                           rd_err_valid;
  logic                           err_rd_ready;
  mbo_err_rec_t                   rd_err_record;
  logic                           err_rd_taken_valid;
  mbo_tag_t                       err_rd_taken;

  mbo_rd_mover #(
      .NUM_FUNCS(NUM_FUNCS),
      .NUM_TAGS (NUM_TAGS),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .parse_rd_release_valid (parse_rd_release_valid),
      .rd_parse_release_ready (rd_parse_release_ready),
      .parse_rd_release       (parse_rd_release),
      .rd_walk_req_valid      (rd_walk_req_valid),
      .walk_rd_req_ready      (walk_rd_req_ready),
      .rd_walk_req            (rd_walk_req),
      .walk_rd_rsp_valid      (walk_rd_rsp_valid),
      .walk_rd_rsp            (walk_rd_rsp),
      .rd_hport_ar_valid      (rd_hport_ar_valid),
      .hport_rd_ar_ready      (hport_rd_ar_ready),
      .rd_hport_ar            (rd_hport_ar),
      .hport_rd_r_valid       (hport_rd_r_valid),
      .hport_rd_r             (hport_rd_r),
      .rd_hport_id_stopped    (rd_hport_id_stopped),
      .h2d_tvalid             (h2d_tvalid),
      .h2d_tready             (h2d_tready),
      .h2d_tdata              (h2d_tdata),
      .h2d_tkeep              (h2d_tkeep),
      .h2d_tlast              (h2d_tlast),
      .h2d_tid                (h2d_tid),
      .h2d_tuser              (h2d_tuser),
      .cpl_rd_close_valid     (cpl_rd_close_valid),
      .rd_cpl_close_ready     (rd_cpl_close_ready),
      .cpl_rd_close           (cpl_rd_close),
      .rd_cpl_close_done_valid(rd_cpl_close_done_valid),
      .rd_cpl_close_done      (rd_cpl_close_done),
      .cpl_rd_stop_valid      (cpl_rd_stop_valid),
      .cpl_rd_stop            (cpl_rd_stop),
      .rd_cpl_derr_valid      (rd_cpl_derr_valid),
      .cpl_rd_derr_ready      (cpl_rd_derr_ready),
      .rd_cpl_derr            (rd_cpl_derr),
      .rd_err_valid           (rd_err_valid),
      .err_rd_ready           (err_rd_ready),
      .rd_err_record          (rd_err_record),
      .err_rd_taken_valid     (err_rd_taken_valid),
      .err_rd_taken           (err_rd_taken)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Commands by tag
  bit              tag_in_use            [ TAGS];
  int unsigned     cmd_fn                [ TAGS];
  longint unsigned cmd_prp1              [ TAGS];
  longint unsigned cmd_prp2              [ TAGS];
  int unsigned     cmd_mps               [ TAGS];
  int unsigned     cmd_length            [ TAGS];
  int              cmd_error_beat        [ TAGS];
  int              cmd_error_byte        [ TAGS];
  bit              cmd_read_error        [ TAGS];
  bit              cmd_early_close       [ TAGS];
  bit              cmd_late_close        [ TAGS];
  bit              cmd_requested         [ TAGS];
  int              cmd_cut_beat          [ TAGS];
  int              cmd_close_beat        [ TAGS];
  int              cmd_list_error_at     [ TAGS];
  bit              cmd_list_failed       [ TAGS];
  int unsigned     cmd_beat              [ TAGS];
  bit              cmd_tlast_seen        [ TAGS];
  int              cmd_error_cycle       [ TAGS];
  int unsigned     cmd_records           [ TAGS];
  bit              cmd_record_out        [ TAGS];
  int unsigned     cmd_derrs             [ TAGS];
  bit              walk_valid            [ TAGS];
  int unsigned     walk_cursor           [ TAGS];
  bit              close_expected        [ TAGS];
  int              close_deadline        [ TAGS];
  bit              cmd_stop_early        [ TAGS];
  bit              cmd_window            [ TAGS];
  int              cmd_stop_beat         [ TAGS];
  int              cmd_stop_cycle        [ TAGS];
  longint unsigned cmd_ar_bytes          [ TAGS];
  longint unsigned cmd_ar_bytes_at_stop  [ TAGS];
  int              cmd_cut_rsp_cycle     [ TAGS];
  longint unsigned cmd_read_bytes        [ TAGS];
  longint unsigned cmd_returned_bytes    [ TAGS];
  bit              cmd_unread_at_stop    [ TAGS];
  int              line_return           [ TAGS]            [longint unsigned];
  longint unsigned chunk_addr            [ TAGS]            [$];
  int unsigned     chunk_length          [ TAGS]            [$];

  // Host memory errors by 512-byte block
  bit              error_block           [longint unsigned];

  // Stimulus and model queues
  int unsigned     release_queue         [    $];
  int unsigned     stream_order          [    $];
  int unsigned     close_queue           [    $];
  int              close_due             [    $];
  int unsigned     close_wait            [    $];
  int unsigned     stop_queue            [    $];
  int              stop_due              [    $];
  mbo_chunk_rsp_t  walk_pipe             [    $];
  int              walk_due              [    $];
  longint unsigned burst_addr            [SLOTS]            [$];
  int unsigned     burst_beats           [SLOTS]            [$];
  int              burst_due             [SLOTS]            [$];
  int unsigned     burst_sent            [SLOTS];
  int unsigned     burst_tag             [SLOTS]            [$];
  int unsigned     burst_bytes           [SLOTS]            [$];

  // Knobs per phase
  int              release_percent;
  int              walk_ready_percent;
  int              ar_ready_percent;
  int              r_percent;
  int              tready_percent;
  int              latency_min;
  int              latency_max;
  int              walk_latency_max;
  int              in_flight_limit;

  int              cycle;
  int              errors;
  int              beats_checked;
  int              commands_done;
  int              commands_released;
  int              read_error_commands;
  int              early_close_commands;
  int              late_close_commands;
  int              list_error_commands;
  int              cut_commands;
  int              close_while_queued;
  int              close_while_reading;
  int              close_while_streaming;
  int              offset_seen           [    8];
  int              mid_beat_endings;
  int              split_error_beats;
  int              split_before_phase;
  int              interleaved_beats;
  int              last_r_id;
  int              records_seen;
  int              port_tags             [$];
  int              port_due              [$];
  int              port_last_due;
  bit              port_held;
  int              port_tag;
  int              port_waits;
  int              closes_behind_port;
  int              derrs_seen;
  int              speed_first_cycle;
  int              speed_last_cycle;
  int              speed_beats;
  bit              speed_phase;
  bit              release_taken;
  bit              close_taken;
  int              cut_before_reuse;
  int              close_pick;
  int              stop_commands;
  int              stop_cuts;
  int              stop_after_tlast;
  int              stop_while_queued;
  int              stop_while_reading;
  int              stop_while_streaming;
  int              window_close_before;
  int              window_stop_before;
  int              drain_stop_before;
  int              stop_reads_out;
  int              stopped_data_beats;
  int              unread_stop_ends;
  int              ar_offer_cycle;
  bit              ar_waiting;
  int              stopped_offers;
  int              cut_offers;
  int              held_commands;
  int              held_stall;
  int              held_tag;
  int              close_before_release;

  // Derive memory contents from the address
  function automatic logic [7:0] memory_byte(input longint unsigned addr);
    longint unsigned x;
    x = (addr >> 2) ^ 64'h5bd1_e995_1234_5678;
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 31);
    return x[8*int'(addr%4)+:8];
  endfunction

  // Map a stream byte to its host address
  function automatic longint unsigned host_address(input int unsigned tag, input int unsigned s);
    return prp_address(cmd_prp1[tag], cmd_prp2[tag], cmd_mps[tag], s);
  endfunction

  // Translate a chunk from the PRP rules
  function automatic mbo_chunk_rsp_t walk_chunk(input int unsigned tag,
                                                input int unsigned max_bytes);
    mbo_chunk_rsp_t rsp;
    longint unsigned addr;
    longint unsigned page;
    longint unsigned first_bytes;
    int unsigned to_page;
    int unsigned length;
    rsp     = '0;
    rsp.tag = TAG_W'(tag);
    if (!walk_valid[tag] || walk_cursor[tag] == cmd_length[tag]) begin
      rsp.status = CHUNK_CLOSED;
      if (tag_in_use[tag] && walk_cursor[tag] < cmd_length[tag] && !cmd_list_failed[tag] &&
          cmd_cut_beat[tag] < 0 && cmd_stop_cycle[tag] < 0) begin
        cmd_cut_beat[tag] = int'(walk_cursor[tag] / 32);
        cut_commands++;
      end
      return rsp;
    end
    if (cmd_list_error_at[tag] >= 0 && int'(walk_cursor[tag]) >= cmd_list_error_at[tag]) begin
      rsp.status = CHUNK_ERROR;
      if (!cmd_list_failed[tag]) begin
        cmd_list_failed[tag] = 1'b1;
        cmd_error_beat[tag]  = int'(walk_cursor[tag] / 32);
        cmd_error_byte[tag]  = int'(walk_cursor[tag]);
      end
      return rsp;
    end
    page        = 64'd4096 << cmd_mps[tag];
    first_bytes = page - (cmd_prp1[tag] % page);
    addr        = host_address(tag, walk_cursor[tag]);
    if (longint'(walk_cursor[tag]) < first_bytes) begin
      to_page = int'(first_bytes) - walk_cursor[tag];
    end else begin
      to_page = int'(page) - (walk_cursor[tag] - int'(first_bytes));
    end
    length = cmd_length[tag] - walk_cursor[tag];
    if (max_bytes < length) length = max_bytes;
    if (to_page < length) length = to_page;
    if (512 - int'(addr % 512) < length) length = 512 - int'(addr % 512);
    walk_cursor[tag] += length;
    rsp.fn     = FN_W'(cmd_fn[tag]);
    rsp.addr   = addr;
    rsp.length = CHUNK_W'(length);
    rsp.last   = walk_cursor[tag] == cmd_length[tag];
    rsp.status = CHUNK_OK;
    chunk_addr[tag].push_back(addr);
    chunk_length[tag].push_back(length);
    return rsp;
  endfunction

  // Find the command whose PRP pages hold an address
  function automatic int find_owner(input longint unsigned addr);
    for (int tag = 0; tag < TAGS; tag++) begin
      if (tag_in_use[tag]) begin
        longint unsigned page;
        longint unsigned first_bytes;
        page        = 64'd4096 << cmd_mps[tag];
        first_bytes = page - (cmd_prp1[tag] % page);
        if (addr >= (cmd_prp1[tag] & ~(page - 1)) && addr < cmd_prp1[tag] + first_bytes) begin
          return tag;
        end
        if (longint'(cmd_length[tag]) > first_bytes && addr >= cmd_prp2[tag] &&
            addr < cmd_prp2[tag] + page) begin
          return tag;
        end
      end
    end
    return -1;
  endfunction

  // Clear the per-command state of a tag
  task automatic clear_command(input int unsigned tag);
    cmd_error_beat[tag]     = -1;
    cmd_error_byte[tag]     = -1;
    cmd_read_error[tag]     = 1'b0;
    cmd_early_close[tag]    = 1'b0;
    cmd_late_close[tag]     = 1'b0;
    cmd_requested[tag]      = 1'b0;
    cmd_cut_beat[tag]       = -1;
    cmd_close_beat[tag]     = -1;
    cmd_list_error_at[tag]  = -1;
    cmd_list_failed[tag]    = 1'b0;
    cmd_beat[tag]           = 0;
    cmd_tlast_seen[tag]     = 1'b0;
    cmd_error_cycle[tag]    = -1;
    cmd_records[tag]        = 0;
    cmd_record_out[tag]     = 1'b0;
    cmd_derrs[tag]          = 0;
    close_expected[tag]     = 1'b0;
    cmd_stop_early[tag]     = 1'b0;
    cmd_window[tag]         = 1'b0;
    cmd_stop_beat[tag]      = -1;
    cmd_stop_cycle[tag]     = -1;
    cmd_ar_bytes[tag]       = 0;
    cmd_cut_rsp_cycle[tag]  = -1;
    cmd_read_bytes[tag]     = 0;
    cmd_returned_bytes[tag] = 0;
    cmd_unread_at_stop[tag] = 1'b0;
    line_return[tag].delete();
    chunk_addr[tag].delete();
    chunk_length[tag].delete();
  endtask

  // Create one command
  task automatic new_command(input bit speed);
    int unsigned tag;
    int unsigned roll;
    int unsigned mps;
    longint unsigned page;
    longint unsigned offset;
    int unsigned limit;
    do begin
      tag = (pick(4) == 0 && ADMIN_POOL != 0) ? ADMIN_TAG_BASE + pick(ADMIN_POOL) : pick(IO_POOL);
    end while (tag_in_use[tag]);
    roll = pick(100);
    mps = speed ? 4 : (roll < 70) ? 0 : (roll < 85) ? 4 : 1 + pick(3);
    page = 64'd4096 << mps;
    offset = 4 * longint'(pick(int'(page / 4)));
    roll = pick(100);
    if (roll < 25) offset = 4 * longint'(pick(8));
    else if (roll < 35) offset = page - 4 * (longint'(pick(16)) + 1);
    else if (roll < 45) offset = 512 * longint'(pick(int'(page / 512))) + 4 * longint'(pick(8));
    limit           = int'(2 * page - offset);
    tag_in_use[tag] = 1'b1;
    cmd_fn[tag]     = pick(32);
    cmd_mps[tag]    = mps;
    cmd_prp1[tag]   = ({$urandom(), $urandom()} & ~(page - 1)) | offset;
    cmd_prp2[tag]   = {$urandom(), $urandom()} & ~(page - 1);
    roll            = pick(100);
    if (speed) cmd_length[tag] = limit - 4 * pick(8);
    else if (roll < 20) cmd_length[tag] = 1 + pick(96);
    else if (roll < 45) cmd_length[tag] = 4 * (1 + pick(400));
    else if (roll < 55) cmd_length[tag] = limit;
    else if (roll < 60) cmd_length[tag] = 1 + pick(limit);
    else if (mps == 0) cmd_length[tag] = 4 * (1 + pick(limit / 4));
    else cmd_length[tag] = 4 * (1 + pick(6000));
    if (cmd_length[tag] > limit) cmd_length[tag] = limit;
    if (!speed && pick(100) < 2) cmd_length[tag] = 0;
    clear_command(tag);
    roll = pick(100);
    if (!speed && cmd_length[tag] != 0 && roll < 8) begin
      int unsigned s_pick;
      longint unsigned addr;
      int unsigned s_start;
      s_pick  = pick(cmd_length[tag]);
      addr    = host_address(tag, s_pick);
      s_start = (s_pick > int'(addr % 512)) ? s_pick - int'(addr % 512) : 0;
      error_block[addr & ~64'd511] = 1'b1;
      cmd_read_error[tag] = 1'b1;
      cmd_error_beat[tag] = int'(s_start / 32);
      cmd_error_byte[tag] = int'(s_start);
      read_error_commands++;
    end else if (!speed && cmd_length[tag] != 0 && roll < 12) begin
      cmd_early_close[tag] = 1'b1;
      early_close_commands++;
    end else if (!speed && cmd_length[tag] > 512 && roll < 20) begin
      cmd_late_close[tag] = 1'b1;
      late_close_commands++;
      if (pick(3) != 0) cmd_close_beat[tag] = int'(pick(cmd_length[tag] / 64));
    end else if (!speed && cmd_length[tag] > 512 && roll < 25) begin
      cmd_list_error_at[tag] = 1 + int'(pick(cmd_length[tag] - 1));
      list_error_commands++;
    end else if (!speed && cmd_length[tag] != 0 && roll < 32) begin
      cmd_stop_early[tag] = 1'b1;
      stop_commands++;
      if (pick(2) == 0) cmd_stop_beat[tag] = int'(pick((cmd_length[tag] + 31) / 32));
    end
    if (cmd_length[tag] != 0) begin
      offset_seen[int'(cmd_prp1[tag]%32)/4]++;
      if (cmd_length[tag] % 32 != 0) mid_beat_endings++;
    end
    release_queue.push_back(tag);
  endtask

  // Create a command with a chosen tag, length and page size
  task automatic fixed_command(input int unsigned tag, input int unsigned length,
                               input int unsigned mps, input bit early_close);
    longint unsigned page;
    page                    = 64'd4096 << mps;
    tag_in_use[tag]         = 1'b1;
    cmd_fn[tag]             = pick(32);
    cmd_mps[tag]            = mps;
    cmd_prp1[tag]           = ({$urandom(), $urandom()} & ~(page - 1)) | 4 * longint'(pick(8));
    cmd_prp2[tag]           = {$urandom(), $urandom()} & ~(page - 1);
    cmd_length[tag]         = length;
    clear_command(tag);
    cmd_early_close[tag] = early_close;
    if (early_close) early_close_commands++;
    release_queue.push_back(tag);
  endtask

  // Create a command whose third chunk fails, by a host read error or a list error
  // The first chunk ends 64 bytes plus the given dwords short of a 512-byte block, so every
  // nonzero dword count puts the failed chunk's first byte inside a beat.
  task automatic error_command(input int unsigned tag, input int unsigned dwords, input bit list);
    longint unsigned offset;
    int unsigned s_start;
    fixed_command(tag, 3000, 0, 1'b0);
    offset        = 64 + 4 * longint'(dwords);
    cmd_prp1[tag] = (cmd_prp1[tag] & ~64'hFFF) | offset;
    s_start       = 1024 - int'(offset);
    if (list) begin
      cmd_list_error_at[tag] = int'(s_start);
      list_error_commands++;
    end else begin
      error_block[host_address(tag, s_start)] = 1'b1;
      cmd_read_error[tag] = 1'b1;
      cmd_error_beat[tag] = int'(s_start / 32);
      cmd_error_byte[tag] = int'(s_start);
      read_error_commands++;
    end
  endtask

  // Create a command whose close or stop follows its first host read
  // The host read latency of the phase keeps the first beat well behind that read.
  task automatic window_command(input bit stop);
    int unsigned tag;
    do begin
      tag = (pick(4) == 0 && ADMIN_POOL != 0) ? ADMIN_TAG_BASE + pick(ADMIN_POOL) : pick(IO_POOL);
    end while (tag_in_use[tag]);
    fixed_command(tag, 1024 + 4 * pick(1500), 0, !stop);
    cmd_window[tag] = 1'b1;
    if (stop) begin
      cmd_stop_early[tag] = 1'b1;
      stop_commands++;
    end
  endtask

  // Create a command whose stop follows one of its first beats
  // The host read latency of the phase keeps reads of the command out when the stop lands.
  task automatic drain_stop_command();
    int unsigned tag;
    do begin
      tag = (pick(4) == 0 && ADMIN_POOL != 0) ? ADMIN_TAG_BASE + pick(ADMIN_POOL) : pick(IO_POOL);
    end while (tag_in_use[tag]);
    fixed_command(tag, 2048 + 4 * pick(1500), 0, 1'b0);
    cmd_stop_early[tag] = 1'b1;
    cmd_stop_beat[tag]  = int'(pick(8));
    stop_commands++;
  endtask

  // Check that no read of a tag is still out
  task automatic check_reads_back(input int unsigned tag, input string point);
    for (int id = 0; id < SLOTS; id++) begin
      if (burst_tag[id].size() != 0 && burst_tag[id][0] == tag) begin
        $display("ERROR tag %0d has a read on ID %0d still out at its %s", tag, id, point);
        errors++;
      end
    end
  endtask

  // Finish a command once its close is done
  task automatic retire_tag(input int unsigned tag);
    longint unsigned page;
    if (cmd_read_error[tag]) begin
      if (cmd_records[tag] != 1 || cmd_derrs[tag] != 1) begin
        $display("ERROR tag %0d read error reported %0d records and %0d derrs", tag,
                 cmd_records[tag], cmd_derrs[tag]);
        errors++;
      end
    end else if (cmd_records[tag] != 0 || cmd_derrs[tag] != 0) begin
      $display("ERROR tag %0d without read error reported an error", tag);
      errors++;
    end
    tag_in_use[tag] = 1'b0;
    walk_valid[tag] = 1'b0;
    commands_done++;
  endtask

  function automatic bit stop_queued(input int unsigned tag);
    foreach (stop_queue[i]) if (stop_queue[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit close_queued(input int unsigned tag);
    foreach (close_queue[i]) if (close_queue[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Check one H2D beat
  task automatic check_beat();
    int unsigned tag;
    int unsigned beat;
    int unsigned total;
    logic [HSTRB_W-1:0] keep;
    bit flagged;
    bit cut_beat;
    if (stream_order.size() == 0) begin
      $display("ERROR H2D beat with no command released");
      errors++;
      return;
    end
    tag   = stream_order[0];
    beat  = cmd_beat[tag];
    total = (cmd_length[tag] + 31) / 32;

    // Take a flagged TLAST beat after a walker cut as the cut
    // Queued reads of the tag are dropped at the cut, so the cut follows the whole beats of the
    // chunks whose reads were issued.
    if (cmd_cut_beat[tag] >= 0 && cmd_stop_cycle[tag] < 0) begin
      total = (h2d_tuser && h2d_tlast) ? beat + 1 : beat + 2;
      if (h2d_tuser && h2d_tlast && longint'(beat) != cmd_read_bytes[tag] / 32) begin
        $display("ERROR tag %0d cut after %0d beats, %0d bytes read", tag, beat,
                 cmd_read_bytes[tag]);
        errors++;
      end
      if (int'(beat) > cmd_cut_beat[tag]) begin
        $display("ERROR tag %0d beat %0d sent past its cut at beat %0d", tag, beat,
                 cmd_cut_beat[tag]);
        errors++;
      end
    end

    // Take a flagged TLAST beat after a stop as the cut
    // Only bytes whose read was issued by the stop may come before it.
    if (cmd_stop_cycle[tag] >= 0 && h2d_tuser && h2d_tlast) begin
      total = beat + 1;
      if (longint'(32 * beat) > cmd_ar_bytes_at_stop[tag]) begin
        $display("ERROR tag %0d cut after %0d beats, only %0d bytes read by its stop", tag, beat,
                 cmd_ar_bytes_at_stop[tag]);
        errors++;
      end
      stop_cuts++;
    end else if (cmd_stop_cycle[tag] >= 0 && longint'(32 * beat) >= cmd_ar_bytes_at_stop[tag]) begin
      $display("ERROR tag %0d beat %0d sent after its stop, only %0d bytes read by then", tag,
               beat, cmd_ar_bytes_at_stop[tag]);
      errors++;
    end

    keep = '1;
    if (beat == total - 1 && cmd_length[tag] % 32 != 0) begin
      keep = HSTRB_W'((33'd1 << (cmd_length[tag] % 32)) - 1);
    end
    cut_beat = (cmd_cut_beat[tag] >= 0 && cmd_stop_cycle[tag] < 0 && beat == total - 1) ||
        (cmd_stop_cycle[tag] >= 0 && int'(beat) == int'(total) - 1 && h2d_tuser);
    flagged = (cmd_error_beat[tag] >= 0 && int'(beat) >= cmd_error_beat[tag]) || cut_beat;
    if (int'(h2d_tid) != int'(tag) || h2d_tlast != (beat == total - 1) || h2d_tkeep != keep ||
        h2d_tuser != flagged) begin
      $display(
          "ERROR beat %0d of tag %0d: tid %0d tlast %0d tkeep %h tuser %0d, want tlast %0d tkeep %h tuser %0d",
          beat, tag, h2d_tid, h2d_tlast, h2d_tkeep, h2d_tuser, beat == total - 1, keep, flagged);
      errors++;
    end else if (flagged) begin
      if (h2d_tdata != '0) begin
        $display("ERROR flagged beat %0d of tag %0d carries data", beat, tag);
        errors++;
      end
      if (!cut_beat && int'(beat) == cmd_error_beat[tag] && cmd_error_byte[tag] % 32 != 0) begin
        split_error_beats++;
      end
    end else begin
      for (int k = 0; k < HBEAT_BYTES; k++) begin
        if (keep[k]) begin
          logic [7:0] want;
          want = memory_byte(host_address(tag, 32 * beat + k));
          if (h2d_tdata[8*k+:8] != want) begin
            $display("ERROR tag %0d beat %0d byte %0d: got %h want %h (len %0d prp1 %h)", tag,
                     beat, k, h2d_tdata[8*k+:8], want, cmd_length[tag], cmd_prp1[tag]);
            errors++;
            break;
          end
        end
      end

      // Check that a data beat after a stop holds only bytes read before it
      // A beat taken at the edge that samples the stop was sent ahead of it.
      if (cmd_stop_cycle[tag] >= 0 && cycle > cmd_stop_cycle[tag]) begin
        stopped_data_beats++;
        for (int k = 0; k < HBEAT_BYTES; k++) begin
          longint unsigned line;
          bit read_before;
          line = host_address(tag, 32 * beat + k) & ~64'd31;
          read_before = line_return[tag].exists(line) &&
              line_return[tag][line] < cmd_stop_cycle[tag];
          if (keep[k] && !read_before) begin
            $display("ERROR tag %0d beat %0d carries byte %0d, which was not read by its stop",
                     tag, beat, k);
            errors++;
            break;
          end
        end
      end
    end

    // Check the end of a command stopped before all of its data was read
    if (h2d_tlast && cmd_stop_cycle[tag] >= 0 && cycle > cmd_stop_cycle[tag] &&
        cmd_unread_at_stop[tag]) begin
      unread_stop_ends++;
      if (!h2d_tuser) begin
        $display("ERROR tag %0d stopped with data unread ends without tuser at beat %0d", tag,
                 beat);
        errors++;
      end
    end
    if (h2d_tlast) check_reads_back(tag, "tlast");
    beats_checked++;
    if (cmd_stop_beat[tag] == int'(beat) && cmd_stop_cycle[tag] < 0) begin
      stop_queue.push_back(tag);
      stop_due.push_back(cycle + int'(pick(3)));
    end
    if (cmd_close_beat[tag] == int'(beat)) begin
      close_queue.push_back(tag);
      close_due.push_back(cycle + int'(pick(3)));
    end
    cmd_beat[tag]++;
    if (h2d_tlast || beat == total - 1) begin
      void'(stream_order.pop_front());
      cmd_tlast_seen[tag] = 1'b1;
      close_deadline[tag] = cycle + 200;
      if (cmd_stop_early[tag] && cmd_stop_cycle[tag] < 0 && !stop_queued(tag)) begin
        stop_queue.push_back(tag);
        stop_due.push_back(cycle + int'(pick(3)));
      end else if (cmd_stop_early[tag]) begin
        // The stop is sent or queued, and its close follows it
      end else if (!cmd_early_close[tag] && !cmd_late_close[tag] && chance(50)) begin
        stop_queue.push_back(tag);
        stop_due.push_back(cycle + int'(pick(12)));
        stop_after_tlast++;
      end else if (!cmd_early_close[tag] && !cmd_late_close[tag]) begin
        close_queue.push_back(tag);
        close_due.push_back(cycle + int'(pick(12)));
      end
    end
  endtask

  // Run the bench until every command has retired
  task automatic run_until_idle(input int unsigned commands);
    int start;
    start = cycle;
    while (commands_done < commands || release_queue.size() != 0) begin
      step();
      if (cycle - start > TIMEOUT) begin
        $display("ERROR timeout with %0d of %0d commands done, %0d in stream order", commands_done,
                 commands, stream_order.size());
        errors++;
        $fatal(1, "FAIL tb_mbo_rd_mover: timeout");
      end
    end
  endtask

  // Advance every model by one cycle
  task automatic step();
    bit release_take;
    bit walk_take;
    bit ar_take;
    bit h2d_take;
    bit close_take;
    bit err_take;
    bit derr_take;

    @(negedge clk);
    cycle++;

    // Drop the requests taken at the last edge
    if (release_taken) parse_rd_release_valid = 1'b0;
    if (close_taken) cpl_rd_close_valid = 1'b0;

    // Send a due stop, which has no handshake, and queue the close behind it
    cpl_rd_stop_valid = 1'b0;
    foreach (stop_queue[i]) begin
      int unsigned tag;
      if (stop_due[i] > cycle) continue;
      tag = stop_queue[i];
      stop_queue.delete(i);
      stop_due.delete(i);
      cpl_rd_stop_valid         = 1'b1;
      cpl_rd_stop.tag           = TAG_W'(tag);
      cmd_stop_cycle[tag]       = cycle;
      cmd_ar_bytes_at_stop[tag] = cmd_ar_bytes[tag];
      cmd_unread_at_stop[tag]   = cmd_returned_bytes[tag] < longint'(cmd_length[tag]);
      walk_valid[tag]           = 1'b0;
      if (!cmd_tlast_seen[tag]) begin
        if (!cmd_requested[tag]) stop_while_queued++;
        else if (cmd_beat[tag] == 0) stop_while_reading++;
        else stop_while_streaming++;
        if (cmd_beat[tag] != 0 && cmd_read_bytes[tag] > cmd_returned_bytes[tag]) stop_reads_out++;
      end
      close_queue.push_back(tag);
      close_due.push_back(cycle + 1 + int'(pick(6)));
      break;
    end

    // Sample the pulses of the last edge
    if (rd_cpl_close_done_valid) begin
      int unsigned tag;
      tag = int'(rd_cpl_close_done.tag);
      if (!close_expected[tag]) begin
        $display("ERROR close done for tag %0d without a close", tag);
        errors++;
      end else if (!cmd_tlast_seen[tag] && cmd_length[tag] != 0) begin
        $display("ERROR close done for tag %0d before its TLAST", tag);
        errors++;
      end else if (cmd_record_out[tag]) begin
        $display("ERROR close done for tag %0d before the port took its record", tag);
        errors++;
      end
      close_expected[tag] = 1'b0;
      check_reads_back(tag, "close");
      retire_tag(tag);
    end
    foreach (close_wait[i]) begin
      int unsigned tag;
      tag = close_wait[i];
      if (close_expected[tag] && (cmd_tlast_seen[tag] || cmd_length[tag] == 0) &&
          !cmd_record_out[tag] && cycle > close_deadline[tag]) begin
        $display("ERROR close of tag %0d not done in time", tag);
        errors++;
        close_expected[tag] = 1'b0;
      end
    end
    for (int i = close_wait.size() - 1; i >= 0; i--) begin
      if (!close_expected[close_wait[i]]) close_wait.delete(i);
    end

    // Drive the release
    if (!parse_rd_release_valid && release_queue.size() != 0 && chance(
            release_percent
        ) && stream_order.size() < in_flight_limit) begin
      int unsigned tag;
      tag                     = release_queue[0];
      parse_rd_release_valid  = 1'b1;
      parse_rd_release.tag    = TAG_W'(tag);
      parse_rd_release.fn     = FN_W'(cmd_fn[tag]);
      parse_rd_release.length = LEN_W'(cmd_length[tag]);
    end

    // Drive the walker
    walk_rd_req_ready = chance(walk_ready_percent);
    walk_rd_rsp_valid = 1'b0;
    if (walk_pipe.size() != 0 && walk_due[0] <= cycle) begin
      walk_rd_rsp_valid = 1'b1;
      walk_rd_rsp       = walk_pipe.pop_front();
      void'(walk_due.pop_front());
      if (walk_rd_rsp.status == CHUNK_CLOSED && tag_in_use[walk_rd_rsp.tag] &&
          cmd_cut_beat[walk_rd_rsp.tag] >= 0 && cmd_cut_rsp_cycle[walk_rd_rsp.tag] < 0) begin
        cmd_cut_rsp_cycle[walk_rd_rsp.tag] = cycle;
      end
    end

    // Drive the host port
    hport_rd_ar_ready = chance(ar_ready_percent);
    hport_rd_r_valid  = 1'b0;
    if (chance(r_percent)) begin
      int ready_ids[$];
      for (int id = 0; id < SLOTS; id++) begin
        if (burst_due[id].size() != 0 && burst_due[id][0] <= cycle) ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0) begin
        int id;
        longint unsigned line;
        id   = ready_ids[pick(ready_ids.size())];
        line = burst_addr[id][0] + 32 * longint'(burst_sent[id]);
        hport_rd_r_valid = 1'b1;
        hport_rd_r.id    = HID_W'(id);
        for (int k = 0; k < HBEAT_BYTES; k++) begin
          hport_rd_r.data[8*k+:8] = memory_byte(line + longint'(k));
        end
        hport_rd_r.resp = RESP_OKAY;
        if (error_block.exists(line & ~64'd511)) begin
          int owner;
          hport_rd_r.resp = RESP_SLVERR;
          owner = find_owner(line);
          if (owner >= 0 && cmd_error_cycle[owner] < 0) cmd_error_cycle[owner] = cycle;
        end
        line_return[burst_tag[id][0]][line] = cycle;
        burst_sent[id]++;
        hport_rd_r.last = burst_sent[id] == burst_beats[id][0];
        if (id != last_r_id && last_r_id >= 0 && burst_sent[id] > 1) interleaved_beats++;
        last_r_id = id;
        if (hport_rd_r.last) begin
          cmd_returned_bytes[burst_tag[id][0]] += longint'(burst_bytes[id][0]);
          void'(burst_addr[id].pop_front());
          void'(burst_beats[id].pop_front());
          void'(burst_due[id].pop_front());
          void'(burst_tag[id].pop_front());
          void'(burst_bytes[id].pop_front());
          burst_sent[id] = 0;
        end
      end
    end

    // Pulse the port's take of the oldest record
    err_rd_taken_valid = 1'b0;
    if (!port_held && port_tags.size() != 0 && port_due[0] <= cycle) begin
      int unsigned tag;
      tag = port_tags.pop_front();
      void'(port_due.pop_front());
      err_rd_taken_valid = 1'b1;
      err_rd_taken.tag   = TAG_W'(tag);
      cmd_record_out[tag] = 1'b0;
      if (cmd_tlast_seen[tag] && (close_expected[tag] || close_queued(tag))) closes_behind_port++;
      if (close_deadline[tag] < cycle + 200) close_deadline[tag] = cycle + 200;
    end

    // Drive the stream, close and error sinks
    h2d_tready = chance(tready_percent);
    err_rd_ready = chance(50);
    cpl_rd_derr_ready = chance(50);
    if (!cpl_rd_close_valid) begin
      foreach (close_queue[i]) begin
        if (close_due[i] <= cycle) begin
          cpl_rd_close_valid = 1'b1;
          cpl_rd_close.tag   = TAG_W'(close_queue[i]);
          close_pick         = i;
          break;
        end
      end
    end

    // Apply the handshakes of the coming edge
    #1;
    release_take  = parse_rd_release_valid && rd_parse_release_ready;
    release_taken = release_take;
    walk_take     = rd_walk_req_valid && walk_rd_req_ready;
    ar_take       = rd_hport_ar_valid && hport_rd_ar_ready;
    if (rd_hport_ar_valid && !ar_waiting) ar_offer_cycle = cycle;
    ar_waiting  = rd_hport_ar_valid && !hport_rd_ar_ready;
    h2d_take    = h2d_tvalid && h2d_tready;
    close_take  = cpl_rd_close_valid && rd_cpl_close_ready;
    close_taken = close_take;
    err_take    = rd_err_valid && err_rd_ready;
    derr_take   = rd_cpl_derr_valid && cpl_rd_derr_ready;

    if (release_take) begin
      int unsigned tag;
      tag = release_queue.pop_front();
      walk_valid[tag] = cmd_stop_cycle[tag] < 0 && !close_expected[tag];
      walk_cursor[tag] = 0;
      commands_released++;
      if (cmd_length[tag] != 0) stream_order.push_back(tag);
      if (cmd_window[tag]) begin
        // The close or stop follows the first host read
      end else if (cmd_stop_early[tag] && cmd_stop_beat[tag] >= 0) begin
        // The stop follows a chosen beat
      end else if (cmd_stop_early[tag]) begin
        stop_queue.push_back(tag);
        stop_due.push_back(cycle + ((pick(4) == 0) ? int'(pick(3)) : int'(pick(900))));
      end else if (cmd_early_close[tag] || cmd_length[tag] == 0) begin
        close_queue.push_back(tag);
        close_due.push_back(cycle + int'(pick(3)));
      end else if (cmd_late_close[tag] && cmd_close_beat[tag] < 0) begin
        close_queue.push_back(tag);
        close_due.push_back(cycle + 20 + int'(pick(1500)));
      end
    end

    if (walk_take) begin
      int due;
      due = cycle + 2 + int'(pick(walk_latency_max));
      if (walk_due.size() != 0 && walk_due[walk_due.size()-1] > due)
        due = walk_due[walk_due.size()-1];
      if (!tag_in_use[rd_walk_req.tag]) begin
        $display("ERROR chunk request for idle tag %0d", rd_walk_req.tag);
        errors++;
      end
      if (rd_walk_req.max_bytes == 0 || rd_walk_req.max_bytes > CHUNK_W'(CHUNK_BYTES)) begin
        $display("ERROR chunk request for %0d bytes", rd_walk_req.max_bytes);
        errors++;
      end
      cmd_requested[rd_walk_req.tag] = 1'b1;
      walk_pipe.push_back(walk_chunk(int'(rd_walk_req.tag), int'(rd_walk_req.max_bytes)));
      walk_due.push_back(due);
    end

    if (ar_take) begin
      int owner;
      int id;
      int latency;
      int unsigned chunk_bytes;
      longint unsigned addr;
      id    = int'(rd_hport_ar.id);
      addr  = rd_hport_ar.addr;
      owner = find_owner(addr);
      if (id >= SLOTS || addr % 32 != 0 || (addr % 512) + 32 * (longint'(rd_hport_ar.len) + 1) > 512) begin
        $display("ERROR read id %0d addr %h len %0d", id, addr, rd_hport_ar.len);
        errors++;
      end else if (owner < 0) begin
        $display("ERROR read at %h belongs to no command", addr);
        errors++;
      end else begin
        if (int'(rd_hport_ar.fn) != int'(cmd_fn[owner])) begin
          $display("ERROR read for tag %0d carries fn %0d", owner, rd_hport_ar.fn);
          errors++;
        end
        // Check that no read is offered after its stop reached the mover
        // A stop is sampled at the edge that ends its cycle, and a walker cut one cycle later.
        // An address already offered then stays offered until taken.
        if (cmd_stop_cycle[owner] >= 0 && cycle > cmd_stop_cycle[owner]) begin
          stopped_offers++;
          if (ar_offer_cycle > cmd_stop_cycle[owner]) begin
            $display("ERROR read for tag %0d offered %0d cycles after its stop", owner,
                     ar_offer_cycle - cmd_stop_cycle[owner]);
            errors++;
          end
        end
        if (cmd_cut_rsp_cycle[owner] >= 0 && cycle > cmd_cut_rsp_cycle[owner] + 1) begin
          cut_offers++;
          if (ar_offer_cycle > cmd_cut_rsp_cycle[owner] + 1) begin
            $display("ERROR read for tag %0d offered %0d cycles after its walker cut", owner,
                     ar_offer_cycle - cmd_cut_rsp_cycle[owner]);
            errors++;
          end
        end
        if (cmd_window[owner] && cmd_ar_bytes[owner] == 0) begin
          if (cmd_stop_early[owner]) begin
            stop_queue.push_back(owner);
            stop_due.push_back(cycle + 1 + int'(pick(3)));
          end else begin
            close_queue.push_back(owner);
            close_due.push_back(cycle + 1 + int'(pick(3)));
          end
        end
        cmd_ar_bytes[owner] += 32 * (longint'(rd_hport_ar.len) + 1);

        // Add the stream bytes of the chunk this read covers
        while (chunk_addr[owner].size() != 0 && (chunk_addr[owner][0] & ~64'd31) != addr) begin
          void'(chunk_addr[owner].pop_front());
          void'(chunk_length[owner].pop_front());
        end
        chunk_bytes = 0;
        if (chunk_addr[owner].size() == 0) begin
          $display("ERROR read at %h for tag %0d covers no chunk translated for it", addr, owner);
          errors++;
        end else begin
          chunk_bytes = chunk_length[owner].pop_front();
          cmd_read_bytes[owner] += longint'(chunk_bytes);
          void'(chunk_addr[owner].pop_front());
        end
        if (cmd_error_cycle[owner] >= 0 && cycle > cmd_error_cycle[owner] + 40) begin
          $display("ERROR read for tag %0d issued %0d cycles after its read error", owner,
                   cycle - cmd_error_cycle[owner]);
          errors++;
        end
        if (burst_due[id].size() != 0) begin
          $display("ERROR read on ID %0d while its slot still has a read outstanding", id);
          errors++;
        end
        latency = latency_min + int'(pick(latency_max - latency_min + 1));
        burst_addr[id].push_back(addr);
        burst_beats[id].push_back(rd_hport_ar.len + 1);
        burst_due[id].push_back(cycle + latency);
        burst_tag[id].push_back(owner);
        burst_bytes[id].push_back(chunk_bytes);
      end
    end

    if (h2d_take) begin
      check_beat();
      if (speed_phase) begin
        if (speed_beats == 0) speed_first_cycle = cycle;
        speed_last_cycle = cycle;
        speed_beats++;
      end
    end

    if (close_take) begin
      int unsigned tag;
      tag = close_queue[close_pick];
      close_queue.delete(close_pick);
      close_due.delete(close_pick);
      close_expected[tag] = 1'b1;
      close_deadline[tag] = cycle + 200;
      close_wait.push_back(tag);
      walk_valid[tag] = 1'b0;
      foreach (release_queue[i]) if (release_queue[i] == tag) close_before_release++;
      if (cmd_length[tag] != 0 && !cmd_tlast_seen[tag]) begin
        if (!cmd_requested[tag]) close_while_queued++;
        else if (cmd_beat[tag] == 0) close_while_reading++;
        else close_while_streaming++;
      end
    end

    if (err_take) begin
      int unsigned tag;
      tag = int'(rd_err_record.tag);
      records_seen++;
      if (rd_err_record.code != ERR_DATA_READ || !rd_err_record.tag_valid ||
          int'(rd_err_record.fn) != int'(cmd_fn[tag])) begin
        $display("ERROR bad error record code %h tag %0d fn %0d", rd_err_record.code, tag,
                 rd_err_record.fn);
        errors++;
      end
      cmd_records[tag]++;
      cmd_record_out[tag] = 1'b1;
      port_last_due = cycle + 2 + records_seen % 4;
      if (port_due.size() != 0 && port_last_due < port_due[$]) port_last_due = port_due[$];
      port_tags.push_back(tag);
      port_due.push_back(port_last_due);
    end

    if (derr_take) begin
      int unsigned tag;
      tag = int'(rd_cpl_derr.tag);
      derrs_seen++;
      if (rd_cpl_derr.kind != DERR_TRANSFER) begin
        $display("ERROR derr for tag %0d has kind %0d", tag, rd_cpl_derr.kind);
        errors++;
      end
      cmd_derrs[tag]++;
    end
  endtask

  initial begin
    int  seed;
    real busy;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_rd_mover: seed %0d, %0d tags, %0d slots", seed, TAGS, SLOTS);

    rst_n                  = 1'b0;
    parse_rd_release_valid = 1'b0;
    parse_rd_release       = '0;
    walk_rd_req_ready      = 1'b0;
    walk_rd_rsp_valid      = 1'b0;
    walk_rd_rsp            = '0;
    hport_rd_ar_ready      = 1'b0;
    hport_rd_r_valid       = 1'b0;
    hport_rd_r             = '0;
    h2d_tready             = 1'b0;
    cpl_rd_close_valid     = 1'b0;
    cpl_rd_stop_valid      = 1'b0;
    cpl_rd_stop            = '0;
    cpl_rd_close           = '0;
    cpl_rd_derr_ready      = 1'b0;
    err_rd_ready           = 1'b0;
    err_rd_taken_valid     = 1'b0;
    err_rd_taken           = '0;
    port_held              = 1'b0;
    last_r_id              = -1;
    in_flight_limit        = MAX_IN_FLIGHT;
    ar_offer_cycle         = 0;
    ar_waiting             = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // Run random traffic with every offset, errors and early closes
    $display("tb_mbo_rd_mover: random phase, %0d commands", RANDOM_COMMANDS);
    release_percent    = 60;
    walk_ready_percent = 75;
    ar_ready_percent   = 70;
    r_percent          = 85;
    tready_percent     = 70;
    latency_min        = 10;
    latency_max        = 300;
    walk_latency_max   = 6;
    for (int i = 0; i < RANDOM_COMMANDS; i++) begin
      new_command(1'b0);
      if (i % 50 == 49) begin
        run_until_idle(i + 1);
        $display("tb_mbo_rd_mover: %0d commands done, %0d beats checked, %0d errors",
                 commands_done, beats_checked, errors);
      end
    end
    run_until_idle(RANDOM_COMMANDS);

    // Close a write queued behind a 2 MiB write, then reuse its tag
    $display("tb_mbo_rd_mover: queued close phase, tag %0d behind a 2 MiB command", CUT_TAG);
    cut_before_reuse = cut_commands;
    fixed_command(LONG_TAG, MAX_XFER_BYTES, 9, 1'b0);
    fixed_command(CUT_TAG, 4096, 0, 1'b1);
    run_until_idle(RANDOM_COMMANDS + 2);
    if (cut_commands != cut_before_reuse + 1 || cmd_cut_beat[CUT_TAG] != 0) begin
      $display("ERROR queued close of tag %0d was not cut short at its first beat", CUT_TAG);
      errors++;
    end
    fixed_command(CUT_TAG, 4096, 0, 1'b0);
    run_until_idle(RANDOM_COMMANDS + 3);
    $display("tb_mbo_rd_mover: queued close phase done, %0d errors", errors);

    // Fail a chunk behind every PRP1 dword offset
    $display("tb_mbo_rd_mover: split error phase, %0d commands", SPLIT_COMMANDS);
    split_before_phase = split_error_beats;
    for (int d = 0; d < 8; d++) begin
      error_command(SPLIT_TAG + d, d, 1'b0);
      error_command(SPLIT_TAG + 8 + d, d, 1'b1);
    end
    run_until_idle(RANDOM_COMMANDS + 3 + SPLIT_COMMANDS);
    if (split_error_beats - split_before_phase != 14) begin
      $display("ERROR %0d failed chunks started inside a flagged beat, want 14",
               split_error_beats - split_before_phase);
      errors++;
    end
    $display("tb_mbo_rd_mover: split error phase done, %0d errors", errors);

    // Measure the stream rate under long latency
    // Reseed first, so the commands of this phase do not depend on the timing of the
    // phases before it. The error blocks of those phases are cleared, because the reseeded
    // commands can reuse their addresses.
    $display("tb_mbo_rd_mover: rate phase, %0d commands of up to 128 KiB, latency %0d",
             SPEED_COMMANDS, SPEED_LATENCY);
    void'($urandom(seed));
    error_block.delete();
    release_percent    = 100;
    walk_ready_percent = 100;
    ar_ready_percent   = 100;
    r_percent          = 100;
    tready_percent     = 100;
    latency_min        = SPEED_LATENCY;
    latency_max        = SPEED_LATENCY;
    walk_latency_max   = 1;
    speed_phase        = 1'b1;
    for (int i = 0; i < SPEED_COMMANDS; i++) begin
      new_command(1'b1);
    end
    run_until_idle(RANDOM_COMMANDS + 3 + SPLIT_COMMANDS + SPEED_COMMANDS);
    speed_phase = 1'b0;
    busy = real'(speed_beats) / real'(speed_last_cycle - speed_first_cycle + 1);

    // Close or stop commands between their first host read and their first beat
    // Random timing lands few closes and stops there at small sizes, so this phase places them.
    $display("tb_mbo_rd_mover: read window phase, %0d commands, latency %0d to %0d",
             WINDOW_COMMANDS, WINDOW_LATENCY, 3 * WINDOW_LATENCY);
    window_close_before = close_while_reading;
    window_stop_before  = stop_while_reading;
    release_percent     = 60;
    walk_ready_percent  = 75;
    ar_ready_percent    = 70;
    r_percent           = 85;
    tready_percent      = 70;
    latency_min         = WINDOW_LATENCY;
    latency_max         = 3 * WINDOW_LATENCY;
    walk_latency_max    = 6;
    for (int i = 0; i < WINDOW_COMMANDS; i++) begin
      window_command(i % 2 == 1);
    end
    run_until_idle(RANDOM_COMMANDS + 3 + SPLIT_COMMANDS + SPEED_COMMANDS + WINDOW_COMMANDS);
    $display("tb_mbo_rd_mover: read window phase done, %0d closes and %0d stops landed, %0d errors",
             close_while_reading - window_close_before, stop_while_reading - window_stop_before,
             errors);

    // Stop commands after their first beat while their later reads are still out
    // Commands queued behind others have all of their data back before their first beat, so
    // this phase runs one command at a time.
    $display("tb_mbo_rd_mover: drain stop phase, %0d commands, latency %0d to %0d", DRAIN_COMMANDS,
             WINDOW_LATENCY, 3 * WINDOW_LATENCY);
    drain_stop_before = stop_reads_out;
    for (int i = 0; i < DRAIN_COMMANDS; i++) begin
      drain_stop_command();
      run_until_idle(
          RANDOM_COMMANDS + 3 + SPLIT_COMMANDS + SPEED_COMMANDS + WINDOW_COMMANDS + i + 1);
    end
    $display("tb_mbo_rd_mover: drain stop phase done, %0d stops landed with reads out, %0d errors",
             stop_reads_out - drain_stop_before, errors);

    // Stop and close a command whose release is still offered to a full mover
    // The stream is held until the release queue backs up, so the close reaches the mover ahead
    // of the release it must wait for.
    $display("tb_mbo_rd_mover: held release phase, stream held until the release queue is full");
    release_percent    = 100;
    walk_ready_percent = 100;
    ar_ready_percent   = 100;
    r_percent          = 100;
    tready_percent     = 0;
    latency_min        = 10;
    latency_max        = 40;
    walk_latency_max   = 2;
    in_flight_limit    = TAGS;
    held_commands      = 0;
    held_stall         = 0;
    while (held_stall < HELD_STALL_CYCLES) begin
      if (release_queue.size() == 0) begin
        int unsigned tag;
        if (held_commands == IO_POOL - 8) begin
          $display("ERROR release queue still open after %0d held commands", held_commands);
          errors++;
          $fatal(1, "FAIL tb_mbo_rd_mover: release queue never filled");
        end
        do tag = pick(IO_POOL); while (tag_in_use[tag]);
        fixed_command(tag, 32 * (1 + pick(4)), 0, 1'b0);
        held_commands++;
      end
      step();
      held_stall = (parse_rd_release_valid && !rd_parse_release_ready) ? held_stall + 1 : 0;
    end
    held_tag = int'(release_queue[0]);
    cmd_stop_early[held_tag] = 1'b1;
    stop_commands++;
    stop_queue.push_back(held_tag);
    stop_due.push_back(cycle + 1);
    $display("tb_mbo_rd_mover: release of tag %0d held after %0d commands, stop and close sent",
             held_tag, held_commands);
    repeat (HELD_WAIT_CYCLES) step();
    tready_percent = 100;
    run_until_idle(RANDOM_COMMANDS + 3 + SPLIT_COMMANDS + SPEED_COMMANDS + WINDOW_COMMANDS +
                   DRAIN_COMMANDS + held_commands);
    in_flight_limit = MAX_IN_FLIGHT;
    if (close_before_release != 1 || cmd_beat[held_tag] != 1) begin
      $display("ERROR held release of tag %0d: %0d closes ahead of a release, %0d beats", held_tag,
               close_before_release, cmd_beat[held_tag]);
      errors++;
    end
    $display("tb_mbo_rd_mover: held release phase done, %0d errors", errors);

    // Hold the error port across read errors, so each close must wait for its record
    $display("tb_mbo_rd_mover: held port phase, %0d read errors, port held %0d cycles",
             PORT_COMMANDS, PORT_HOLD_CYCLES);
    port_held  = 1'b1;
    port_waits = closes_behind_port;
    for (int i = 0; i < PORT_COMMANDS; i++) begin
      do port_tag = int'(pick(IO_POOL)); while (tag_in_use[port_tag]);
      error_command(port_tag, pick(8), 1'b0);
    end
    repeat (PORT_HOLD_CYCLES) step();
    port_held = 1'b0;
    run_until_idle(RANDOM_COMMANDS + 3 + SPLIT_COMMANDS + SPEED_COMMANDS + WINDOW_COMMANDS +
                   DRAIN_COMMANDS + held_commands + PORT_COMMANDS);
    port_waits = closes_behind_port - port_waits;
    if (port_waits < PORT_COMMANDS / 2) begin
      $display("ERROR only %0d of %0d closes waited behind the held port", port_waits,
               PORT_COMMANDS);
      errors++;
    end
    $display("tb_mbo_rd_mover: held port phase done, %0d closes waited for their record, %0d errors",
             port_waits, errors);

    $display("tb_mbo_rd_mover: %0d commands, %0d beats checked, %0d interleaved R beats",
             commands_done, beats_checked, interleaved_beats);
    $display("tb_mbo_rd_mover: %0d read error commands, %0d records, %0d derrs, %0d early closes",
             read_error_commands, records_seen, derrs_seen, early_close_commands);
    $display("tb_mbo_rd_mover: %0d closes waited for the port to take their record",
             closes_behind_port);
    $display("tb_mbo_rd_mover: %0d late closes, %0d cut short, %0d list errors",
             late_close_commands, cut_commands, list_error_commands);
    $display("tb_mbo_rd_mover: %0d failed chunks started inside a flagged beat", split_error_beats);
    $display("tb_mbo_rd_mover: closes while queued %0d, reading %0d, streaming %0d",
             close_while_queued, close_while_reading, close_while_streaming);
    $display("tb_mbo_rd_mover: %0d stopped commands, %0d cut by a stop, %0d stops after TLAST",
             stop_commands, stop_cuts, stop_after_tlast);
    $display("tb_mbo_rd_mover: stops while queued %0d, reading %0d, streaming %0d",
             stop_while_queued, stop_while_reading, stop_while_streaming);
    $display("tb_mbo_rd_mover: %0d reads taken after their stop, %0d after their walker cut",
             stopped_offers, cut_offers);
    $display("tb_mbo_rd_mover: %0d stops while streaming with reads out, %0d ends with data unread",
             stop_reads_out, unread_stop_ends);
    $display("tb_mbo_rd_mover: %0d data beats after a stop", stopped_data_beats);
    $display(
        "tb_mbo_rd_mover: PRP1 dword offsets %0d %0d %0d %0d %0d %0d %0d %0d, %0d mid-beat ends",
        offset_seen[0], offset_seen[1], offset_seen[2], offset_seen[3], offset_seen[4],
        offset_seen[5], offset_seen[6], offset_seen[7], mid_beat_endings);
    $display("tb_mbo_rd_mover: H2D busy %0.2f%% (%0d beats in %0d cycles, latency %0d)",
             100.0 * busy, speed_beats, speed_last_cycle - speed_first_cycle + 1, SPEED_LATENCY);

    // Require coverage and rate
    for (int i = 0; i < 8; i++) begin
      if (offset_seen[i] < 20) begin
        $display("ERROR dword offset %0d seen %0d times", i, offset_seen[i]);
        errors++;
      end
    end
    if (read_error_commands < 20 || records_seen != read_error_commands ||
        derrs_seen != read_error_commands || early_close_commands < 10 ||
        mid_beat_endings < 100 || interleaved_beats < 1000 || cut_commands < 20 ||
        split_error_beats < 30 ||
        list_error_commands < 5 || close_while_queued < 5 || close_while_reading < 5 ||
        close_while_streaming < 5 || stop_cuts < 20 || stop_after_tlast < 50 ||
        stop_while_queued < 3 || stop_while_reading < 3 || stop_while_streaming < 3 ||
        stop_reads_out < 20) begin
      $display("ERROR coverage target missed");
      errors++;
    end

    // Hold the rate to its target at the build's slot count only
    // Fewer slots cannot cover the 460-cycle latency, so a layout size reports its rate alone.
    if (SLOTS == ID_RD_NUM && busy < 0.95) begin
      $display("ERROR H2D busy below 95%%");
      errors++;
    end

    if (errors != 0) begin
      $fatal(1, "FAIL tb_mbo_rd_mover: %0d errors", errors);
    end
    $display("PASS tb_mbo_rd_mover");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
